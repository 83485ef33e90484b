#!/usr/bin/env python3
"""Rotation rate sweep at P=64: equalizer output against the fixed state, and LOCKED held at twice the rate."""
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
from check_accuracy import LOCKED, MODS, channel, make_vector, run_model
from check_lock import summary_field
import stream_snr

# rotation rates in rad per symbol; the first is the fixed state
RATES = [0.0, 1e-5, 2e-5]
# the requirement: within 0.3 dB of the fixed state at the example's rate, and no collapse at twice it
EXAMPLE_RATE = 1e-5
ALLOWED_DB = 0.3
MEQ_FIT = 64
# sizing rules of the second-order loop: natural frequency against the rotation per beat, crossover times delay
NATURAL_MIN = 8.0
CROSSOVER_MAX = 0.5
LOOP_BEATS = (28, 30)
# window of one gradient lane: 15 T/2 samples of each input polarization, input RMS 64 per dimension as 1
WINDOW = 15
INPUT_RMS = 64.0


def eigenvalues(run, spc, locked):
    """Eigenvalues of E[w w^H] of the MUP's window on the MEQ input (RSM output) from the first LOCKED on."""
    clocks, samples = stream_snr.read_stream(os.path.join(run, "rsm.txt"), 2 * spc, False)
    samples = samples[:, np.repeat(clocks >= locked, 2 * spc)] / INPUT_RMS
    starts = np.arange(0, samples.shape[1] - WINDOW, 2)
    index = starts[:, None] + np.arange(WINDOW)[None, :]
    windows = np.concatenate([samples[0][index], samples[1][index]], axis=1)
    matrix = windows.T @ np.conj(windows) / len(starts)
    return np.sort(np.linalg.eigvalsh(matrix))[::-1]


def loop(lam, spc, delay):
    """Natural frequency, crossover and phase margin of the DD loop with V, linearized per beat."""
    below = round(np.log2(64 / spc))
    proportional = lam * 2.0 ** -8
    integral = lam * 2.0 ** -(16 + 2 * below)
    leak = 2.0 ** -(14 + below)
    w = np.logspace(-6, np.log10(np.pi), 100000)
    z = np.exp(1j * w)
    gain = (proportional + integral / (z - 1 + leak)) / (z - 1) * z ** -delay
    at = np.argmin(np.abs(np.abs(gain) - 1))
    return np.sqrt(integral), w[at], 180 + np.degrees(np.angle(gain[at]))


def measure(job):
    """One modulation and rate: the DGD row of the penalty budget with the rotation rate set."""
    mod, rate, margin, superframes, spc, nfft, folder, extra = job
    arguments = channel(mod, margin, superframes, spc, ["phase", "ppm"])
    arguments[arguments.index("--sop-rate") + 1] = f"{rate:g}"
    vec = os.path.join(folder, f"{mod}_{rate:g}")
    began = time.time()
    make_vector(vec, arguments)
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    side = 1 << header["bits_per_dim"]
    energy = 2 * (side * side - 1) / 3
    run = vec + "_model"
    result = {"esn0": header["esn0_db"]}
    try:
        summary = run_model(vec, run, mod, nfft, True, False, span=round(8 * header["params"]["cd"]), extra=extra)
        if summary_field(summary, "slips confirmed ") is None:
            raise RuntimeError(f"no check counts in the model's summary: {summary.strip()}")
        _, locked, states = read_status(run)
        result["locked"] = locked
        result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == LOCKED and b != LOCKED)
        if locked is not None:
            sent = stream_snr.read_sent(vec)
            if rate == 0:
                result["eigenvalues"] = [float(v) for v in eigenvalues(run, spc, locked)]
            for unit, fit, derotate in (("meq", MEQ_FIT, True), ("cpr", 1024, False)):
                clocks, symbols = stream_snr.read_stream(os.path.join(run, unit + ".txt"), spc, False)
                symbols = symbols[:, np.repeat(clocks >= locked, spc)]
                value, used = stream_snr.snr(symbols, sent, stream_snr.align(symbols, sent), fit, energy, derotate)
                result[unit] = value
                result[unit + "_share"] = used / symbols.size if symbols.size else 0.0
    except (OSError, RuntimeError, SystemExit, subprocess.CalledProcessError, ValueError) as error:
        result["error"] = f"{type(error).__name__}: {error}"
    finally:
        shutil.rmtree(run, ignore_errors=True)
        shutil.rmtree(vec, ignore_errors=True)
    return mod, rate, result, time.time() - began


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="64qam")
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--margin", type=float, default=1.0, help="dB above the SNR of the BER target")
    parser.add_argument("--superframes", type=int, default=48)
    parser.add_argument("--eq-ctrl", type=int, help="EQ_CTRL written before ACQ_START (reset value when left out)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--name", default="model_track_sweep")
    args = parser.parse_args()
    mods = args.mods.split(",")
    if any(mod not in MODS or mod == "qpsk" for mod in mods):
        raise SystemExit("FAIL unknown modulation")
    os.nice(5)
    checker = Checker(args.name)
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    extra = [] if args.eq_ctrl is None else ["--eq-ctrl", str(args.eq_ctrl)]
    print(f"{args.name}: P={args.spc}, N={args.nfft}, {args.superframes} superframes, {args.margin:g} dB above the "
          f"SNR of BER 2e-2, example channel without phase noise, offset and clock offset, rotation "
          f"{', '.join(f'{rate:g}' for rate in RATES)} rad per symbol, MODE.PILOTS set, FRM checks on"
          + (f", EQ_CTRL {args.eq_ctrl}" if extra else ""))

    jobs = [(mod, rate, args.margin, args.superframes, args.spc, args.nfft, folder, extra)
            for mod in mods for rate in RATES]
    table = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for mod, rate, result, took in pool.map(measure, jobs):
            table[(mod, rate)] = result
            if "error" in result:
                text = result["error"]
            elif result.get("locked") is None:
                text = "no LOCKED"
            else:
                text = (f"LOCKED at clock {result['locked']}, left {result['exits']} times, MEQ {result['meq']:.2f} dB, "
                        f"CPR {result['cpr']:.2f} dB (aligned {result['meq_share']:.0%}/{result['cpr_share']:.0%})")
            print(f"{mod} rotation {rate:g}: Es/N0 {result['esn0']:.2f} dB, {text} ({took:.0f} s)")
            sys.stdout.flush()
    shutil.rmtree(folder, ignore_errors=True)

    for mod in mods:
        for rate in RATES:
            result = table[(mod, rate)]
            checker.check(f"{mod} {rate:g} run", "error" not in result and result.get("locked") is not None,
                          result.get("error", "no LOCKED" if result.get("locked") is None else "reached LOCKED"))
        fixed, example = table[(mod, 0.0)], table[(mod, EXAMPLE_RATE)]
        if "meq" in fixed and "meq" in example:
            loss = fixed["meq"] - example["meq"]
            detail = (f"MEQ {example['meq']:.2f} dB at {EXAMPLE_RATE:g} against {fixed['meq']:.2f} dB with a fixed "
                      f"state, {loss:.2f} dB lower ({ALLOWED_DB} dB allowed)")
            checker.check(f"{mod} rotation {EXAMPLE_RATE:g}", loss <= ALLOWED_DB, detail)
        else:
            checker.check(f"{mod} rotation {EXAMPLE_RATE:g}", False, "no MEQ figure")
        if "eigenvalues" in fixed:
            values = np.array(fixed["eigenvalues"])
            band = values[values >= 0.5 * values[0]]
            print(f"{mod} window eigenvalues with a fixed state: signal band {band[-1]:.2f} to {band[0]:.2f} "
                  f"({len(band)} of {len(values)}), the rest {values[len(band)]:.3f} and below")
            natural = loop(band[-1], args.spc, LOOP_BEATS[1])[0]
            turn = EXAMPLE_RATE * args.spc
            checker.check(f"{mod} natural frequency", natural >= NATURAL_MIN * turn,
                          f"w_n {natural:.2e} rad per beat at lambda {band[-1]:.2f}, {natural / turn:.1f} times the "
                          f"rotation per beat ({NATURAL_MIN:g} needed)")
            for delay in LOOP_BEATS:
                _, crossover, margin = loop(band[0], args.spc, delay)
                checker.check(f"{mod} crossover at {delay} beats", crossover * delay <= CROSSOVER_MAX,
                              f"crossover {crossover:.4f} rad per beat at lambda {band[0]:.2f}, times delay "
                              f"{crossover * delay:.3f} ({CROSSOVER_MAX} allowed), phase margin {margin:.0f} degrees")
        else:
            checker.check(f"{mod} window eigenvalues", False, "no fixed-state run in LOCKED")
        fast = table[(mod, RATES[-1])]
        checker.check(f"{mod} rotation {RATES[-1]:g} held", fast.get("locked") is not None and fast.get("exits") == 0,
                      "no LOCKED" if fast.get("locked") is None else
                      f"LOCKED left {fast.get('exits')} times after the first LOCKED")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
