#!/usr/bin/env python3
"""Penalty budget: the example channel's impairments added one at a time, on both models."""
import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time

import numpy as np

from common import BUILD, Checker, main_guard, read_status
from check_accuracy import (COLLAPSED, IMPAIRMENTS, LOCKED, MODS, TARGET_BER, channel, esn0_for_ber, llr_count,
                            make_vector, run_model)
from check_lock import summary_field
from acq_check import read_truth
import decisions
import stream_snr

# rows of the table, each adding impairments to the one before
ROWS = [
    ("awgn", "AWGN alone"),
    ("clip", "ADC quantization and 1 % clipping"),
    ("cd", "dispersion"),
    ("fixed", "DGD with a fixed state"),
    ("dgd", "DGD with the rotating state"),
    ("phase", "phase noise and frequency offset"),
    ("ppm", "ADC clock offset"),
]
# blocks of the least-squares fit: the MEQ output still carries the carrier, the CPR output should not
MEQ_FIT = 64
CPR_FIT = 1024
GRID_STEP = {1: 128, 2: 57, 3: 28}
# erased payload bits in LOCKED, of symbols neither slipped nor misaligned, at most (Budgets, phase search)
CLEAN_ERASED = 0.003


def measure(job):
    """One row and modulation: the vector, then the fixed and the floating-point model with MODE.PILOTS set."""
    mod, row, margin, superframes, spc, nfft, folder, keep, extra = job
    added = [name for name, _ in ROWS[1:row + 1]]
    # the fixed-state row is the DGD row without the rotation, and the rows after it do not include it
    fixed = ROWS[row][0] == "fixed"
    if fixed:
        added.append("dgd")
    without = [name for name in IMPAIRMENTS if name not in added]
    arguments = channel(mod, margin, superframes, spc, without)
    if fixed:
        at = arguments.index("--sop-rate")
        del arguments[at:at + 2]
    vec = os.path.join(folder, f"{mod}_{ROWS[row][0]}")
    began = time.time()
    make_vector(vec, arguments)
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    slot_bits = 2 * header["bits_per_dim"]
    side = 1 << header["bits_per_dim"]
    energy = 2 * (side * side - 1) / 3
    sent = stream_snr.read_sent(vec)
    kinds = read_truth(os.path.join(vec, "truth.txt"), slot_bits)[1]
    step = GRID_STEP[header["bits_per_dim"]]
    span = round(8 * header["params"]["cd"])
    # quantization noise of the ADC against the signal, both per complex sample
    quantization = 10 * np.log10(header["signal_power_per_level2"] / (header["adc_lsb_per_level"] ** 2 / 6))
    results = {"esn0": header["esn0_db"], "clipped": header["clipped_fraction"], "quantization": quantization}
    for use_float in (False, True):
        name = "float" if use_float else "fixed"
        run = f"{vec}_{name}"
        result = {}
        try:
            summary = run_model(vec, run, mod, nfft, True, use_float, span=span, extra=extra)
            if summary_field(summary, "slips confirmed ") is None:
                raise RuntimeError(f"no check counts in the model's summary: {summary.strip()}")
            _, locked, states = read_status(run)
            result["locked"] = locked
            result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == LOCKED and b != LOCKED)
            if locked is not None:
                result.update(llr_count(vec, run, spc, locked))
                for unit, fit, derotate in (("meq", MEQ_FIT, True), ("cpr", CPR_FIT, False)):
                    clocks, symbols = stream_snr.read_stream(os.path.join(run, unit + ".txt"), spc, use_float)
                    symbols = symbols[:, np.repeat(clocks >= locked, spc)]
                    pieces = stream_snr.align(symbols, sent)
                    value, used = stream_snr.snr(symbols, sent, pieces, fit, energy, derotate)
                    result[unit] = value
                    result[unit + "_share"] = used / symbols.size if symbols.size else 0.0
                    if unit == "cpr":
                        result.update(decisions.hard(symbols, sent, kinds, step, header["bits_per_dim"]))
                result.update(decisions.erasures(vec, run, spc, locked, step, use_float))
        except (OSError, RuntimeError, SystemExit, subprocess.CalledProcessError, ValueError) as error:
            result["error"] = f"{type(error).__name__}: {error}"
        finally:
            if not keep:
                shutil.rmtree(run, ignore_errors=True)
        results[name] = result
    if not keep:
        shutil.rmtree(vec, ignore_errors=True)
    return mod, row, results, time.time() - began


def estimator_check(checker):
    """The SNR estimate on a synthetic stream: swapped, one output conjugated, offset, phase noise and AWGN."""
    rng = np.random.default_rng(1)
    count = 1 << 18
    levels = 2 * rng.integers(0, 4, (2, 2, count)) - 3
    sent = levels[:, 0] + 1j * levels[:, 1]
    energy = 10.0
    for wanted in (12.0, 18.0):
        phase = 0.327 * np.arange(count) + np.cumsum(rng.normal(0.0, np.sqrt(3.27e-5), count))
        clean = np.stack([0.7 * sent[1], 1.3 * np.conj(sent[0])])
        noise = np.sqrt(energy / 10 ** (wanted / 10) / 2) * (rng.normal(size=clean.shape) +
                                                              1j * rng.normal(size=clean.shape))
        received = (clean + noise * np.array([[0.7], [1.3]])) * np.exp(1j * phase)
        received = received[:, 37:]
        pieces = stream_snr.align(received, sent)
        measured, used = stream_snr.snr(received, sent, pieces, MEQ_FIT, energy, derotate=True)
        checker.check(f"estimator at {wanted:g} dB", abs(measured - wanted) <= 0.15 and used >= 0.9 * received.size,
                      f"{measured:.2f} dB on {used} of {received.size} symbols (0.15 dB allowed)")


def cells(result, esn0, mod):
    if "error" in result:
        return "run failed", None
    if result.get("locked") is None:
        return "no LOCKED", None
    # theory gives no SNR for a bit error rate near 0.5
    if result["ber"] >= COLLAPSED:
        needed, penalty = None, "    --"
    else:
        needed = esn0_for_ber(max(result["ber"], 1e-12), mod)
        penalty = f"{esn0 - needed:6.2f}"
    text = (f"{result['meq']:6.2f} {result['cpr']:6.2f} {penalty}  "
            f"(BER {result['ber']:.2e} on {result['bits']} bits, erased {result['erased']:.1%}, aligned "
            f"{result['meq_share']:.0%}/{result['cpr_share']:.0%}; CPR gain {result['gain']:.4f}, hard decisions "
            f"{result['hard_ber']:.2e} on {result['hard_bits']} bits, LLR signs {result['open_ber']:.2e} on "
            f"{result['open_bits']} unerased bits ({result['open_zero']:.2%} at 0), erased {result['erased_all']:.2%} of which aligned and "
            f"unslipped {result['erased_clean']:.2%})")
    return text, None if needed is None else esn0 - needed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam,64qam")
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--margin", type=float, default=1.0, help="dB above the SNR of the BER target")
    # the lock takes up to 27 superframes at P=64 near the threshold
    parser.add_argument("--superframes", type=int, default=48)
    parser.add_argument("--rows", default=",".join(name for name, _ in ROWS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep the vectors and the model's dumps")
    parser.add_argument("--eq-ctrl", type=int, help="EQ_CTRL written before ACQ_START (reset value when left out)")
    parser.add_argument("--name", default="accuracy_budget")
    args = parser.parse_args()
    mods = args.mods.split(",")
    names = [name for name, _ in ROWS]
    rows = [names.index(name) for name in args.rows.split(",") if name in names]
    if len(rows) != len(args.rows.split(",")) or any(mod not in MODS or mod == "qpsk" for mod in mods):
        raise SystemExit("FAIL unknown row or modulation")
    os.nice(5)
    checker = Checker(args.name)
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    print(f"{args.name}: P={args.spc}, N={args.nfft}, {args.superframes} superframes, {args.margin:g} dB above the "
          f"SNR of BER {TARGET_BER:g}, MODE.PILOTS set, FRM checks on, counted from the first LOCKED on; least-squares "
          f"gain and phase per {MEQ_FIT} symbols (MEQ, after a carrier fit) and {CPR_FIT} symbols (CPR)")

    estimator_check(checker)
    extra = [] if args.eq_ctrl is None else ["--eq-ctrl", str(args.eq_ctrl)]
    jobs = [(mod, row, args.margin, args.superframes, args.spc, args.nfft, folder, args.keep, extra)
            for mod in mods for row in rows]
    table = {}
    began = time.time()
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for mod, row, results, took in pool.map(measure, jobs):
            table[(mod, row)] = results
            details = "; ".join(f"{name} " + (results[name].get("error") or
                                               f"LOCKED at clock {results[name].get('locked')}, left "
                                               f"{results[name].get('exits')} times")
                                for name in ("fixed", "float"))
            print(f"{mod} {ROWS[row][0]}: {details} ({took:.0f} s)")
            sys.stdout.flush()
    if not args.keep:
        shutil.rmtree(folder, ignore_errors=True)

    print(f"\n{args.name} summary ({(time.time() - began) / 60:.0f} minutes on {args.jobs} processes): "
          f"MEQ output SNR, SNR after the CPR and required-SNR penalty in dB, fixed then floating-point model")
    for mod in mods:
        print(f"{mod}, theory {esn0_for_ber(TARGET_BER, mod):.2f} dB for {TARGET_BER:g}")
        for row in rows:
            results = table[(mod, row)]
            label = ROWS[row][1] if row == 0 else "+ " + ROWS[row][1]
            text = []
            for name in ("fixed", "float"):
                cell, _ = cells(results[name], results["esn0"], mod)
                text.append(cell)
                result = results[name]
                if "error" in result:
                    checker.check(f"{mod} {ROWS[row][0]} {name} run", False, result["error"])
                elif result.get("locked") is None:
                    checker.check(f"{mod} {ROWS[row][0]} {name} locked", False, "the model never reached LOCKED")
                elif result["ber"] >= COLLAPSED:
                    print(f"skip {mod} {ROWS[row][0]} {name} LLR signs: not compared, the output has collapsed "
                          f"(BER {result['ber']:.2f}, {result['open_bits']} unerased bits)")
                else:
                    # LLR signs against hard decisions on the CPR output, with room for the count's spread
                    room = 3 * np.sqrt(result["hard_ber"] / max(result["hard_bits"], 1))
                    checker.check(f"{mod} {ROWS[row][0]} {name} LLR signs", result["open_ber"] <= result["hard_ber"] + room,
                                  f"{result['open_ber']:.3e} against hard decisions {result['hard_ber']:.3e}")
                    if args.margin == 0:
                        checker.check(f"{mod} {ROWS[row][0]} {name} erasures",
                                      result["erased_clean"] <= CLEAN_ERASED,
                                      f"{result['erased_clean']:.2%} of the payload bits erased in aligned, "
                                      f"unslipped blocks ({CLEAN_ERASED:.1%} allowed)")
            print(f"  {label:36s} Es/N0 {results['esn0']:6.2f}  clipped {results['clipped']:.2%}  "
                  f"quantization {results['quantization']:.1f} dB  fixed {text[0]}  float {text[1]}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
