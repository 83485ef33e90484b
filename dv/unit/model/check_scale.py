#!/usr/bin/env python3
"""Scale of the CPR output against the transmitted grid in LOCKED, at the SNR of the BER target."""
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
from check_accuracy import IMPAIRMENTS, TARGET_BER, channel, make_vector, run_model
from acq_check import read_truth
import decisions
import stream_snr

GRID_STEP = {1: 128, 2: 57, 3: 28}
# least-squares gain of the CPR output on the grid, allowed distance from 1.0 (design review, T-2)
GAIN_ROOM = 0.005
# A dropout of 10 beats at P=64, under the 16-beat LOS debounce, in LOCKED. Its beats and the FE's
# 96-beat hold after it are suspect; the gain is measured over two blocks of the scale's average from
# the end of the hold on, and over as many symbols before the dropout (design review, T-4).
DROPOUT_START = 16 * 8192
DROPOUT_BEATS = 10
HOLD_BEATS = 96


def measure(job):
    mod, superframes, spc, nfft, without, folder, dropout = job
    vec = os.path.join(folder, mod + ("_dropout" if dropout else ""))
    began = time.time()
    extra = ["--dropout", f"{DROPOUT_START}:{DROPOUT_BEATS * spc}"] if dropout else []
    make_vector(vec, channel(mod, 0.0, superframes, spc, without) + extra)
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    dim_bits = header["bits_per_dim"]
    sent = stream_snr.read_sent(vec)
    kinds = read_truth(os.path.join(vec, "truth.txt"), 2 * dim_bits)[1]
    results = {"esn0": header["esn0_db"]}
    for use_float in (False, True):
        name = "float" if use_float else "fixed"
        run = f"{vec}_{name}"
        result = {}
        try:
            run_model(vec, run, mod, nfft, True, use_float, span=round(8 * header["params"].get("cd", 0)))
            _, locked, states = read_status(run)
            result["locked"] = locked
            result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == 9 and b != 9)
            if locked is not None:
                clocks, symbols = stream_snr.read_stream(os.path.join(run, "cpr.txt"), spc, use_float)
                symbols = symbols[:, np.repeat(clocks >= locked, spc)]
                if dropout:
                    after = DROPOUT_START + (DROPOUT_BEATS + HOLD_BEATS) * spc
                    span = 2 << 14
                    before = decisions.hard(symbols, sent, kinds, GRID_STEP[dim_bits], dim_bits,
                                            (DROPOUT_START - span, DROPOUT_START))
                    result["before"] = before["gain"]
                    result["before_ber"] = before["hard_ber"]
                    window = (after, after + span)
                else:
                    window = None
                result.update(decisions.hard(symbols, sent, kinds, GRID_STEP[dim_bits], dim_bits, window))
        except (OSError, RuntimeError, SystemExit, subprocess.CalledProcessError, ValueError) as error:
            result["error"] = f"{type(error).__name__}: {error}"
        finally:
            shutil.rmtree(run, ignore_errors=True)
        results[name] = result
    shutil.rmtree(vec, ignore_errors=True)
    return mod, dropout, results, time.time() - began


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam,64qam")
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--superframes", type=int, default=24)
    parser.add_argument("--without", default=",".join(IMPAIRMENTS),
                        help="impairments of the example channel left out (AWGN alone by default)")
    parser.add_argument("--dropout-mods", default="", help="modulations run with a dropout in LOCKED")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--name", default="model_scale")
    args = parser.parse_args()
    without = [name for name in args.without.split(",") if name]
    if any(name not in IMPAIRMENTS for name in without):
        raise SystemExit("FAIL unknown impairment")
    os.nice(5)
    checker = Checker(args.name)
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    kept = [name for name in IMPAIRMENTS if name not in without]
    print(f"{args.name}: P={args.spc}, N={args.nfft}, {args.superframes} superframes at the SNR of BER {TARGET_BER:g}, "
          f"MODE.PILOTS set, example channel with {', '.join(kept) or 'AWGN alone'}; least-squares gain of the CPR "
          f"output on the transmitted grid per {decisions.HARD_BLOCK} symbols from the first LOCKED on")
    jobs = [(mod, args.superframes, args.spc, args.nfft, without, folder, False) for mod in args.mods.split(",") if mod]
    if args.spc == 64:
        jobs += [(mod, args.superframes, args.spc, args.nfft, without, folder, True)
                 for mod in args.dropout_mods.split(",") if mod]
    else:
        print(f"{args.name}: the dropout case is sized for P=64 and is not run at P={args.spc}")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for mod, dropout, results, took in pool.map(measure, jobs):
            for name in ("fixed", "float"):
                result = results[name]
                label = f"{mod} {name}" + (" after a dropout" if dropout else "")
                if "error" in result:
                    checker.check(label, False, result["error"])
                elif result["locked"] is None:
                    checker.check(label, False, f"no LOCKED at Es/N0 {results['esn0']:.2f} dB")
                elif dropout:
                    gain = result["gain"]
                    checker.check(label, abs(gain - 1.0) <= GAIN_ROOM,
                                  f"gain {gain:.4f} over {2 << 14} symbols from the end of the FE's hold, "
                                  f"{result['before']:.4f} over as many before the {DROPOUT_BEATS}-beat dropout "
                                  f"({GAIN_ROOM:.1%} allowed); hard decisions {result['hard_ber']:.2e} after, "
                                  f"{result['before_ber']:.2e} before; LOCKED at clock {result['locked']}, left "
                                  f"{result['exits']} times ({took:.0f} s)")
                else:
                    gain = result["gain"]
                    checker.check(label, abs(gain - 1.0) <= GAIN_ROOM,
                                  f"gain {gain:.4f} at Es/N0 {results['esn0']:.2f} dB ({GAIN_ROOM:.1%} allowed), "
                                  f"LOCKED at clock {result['locked']}, left {result['exits']} times, hard decisions "
                                  f"{result['hard_ber']:.2e} on {result['hard_bits']} bits ({took:.0f} s)")
            sys.stdout.flush()
    shutil.rmtree(folder, ignore_errors=True)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
