#!/usr/bin/env python3
"""Sample-phase jitter and walk of the timing loop in LOCKED on the example channel, against the channel's own clock."""
import argparse
import json
import math
import multiprocessing
import os
import subprocess
import sys

import numpy as np

from common import BUILD, Checker, main_guard, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
ST_LOCKED = 9
MOD_CODE = {"qpsk": 0, "16qam": 1, "64qam": 2}
EXAMPLE_ARGS = ["--snr-at-ber", "2e-2", "--margin", "3", "--fo", "2e9", "--linewidth", "200e3", "--clip", "0.01",
                "--cd", "48", "--dgd", "2", "--sop-rate", "1e-5"]
EXAMPLE_SPAN = 48
# the slow part of the phase error is taken over 4,096 symbols, at every P
SMOOTH_SYMBOLS = 4096
# the ted test's rule for a step that has pulled in
STEP_TOLERANCE = 0.1
MIN_LOCKED_SYMBOLS = 65536
ROLLOFF = 0.2


def derivative_power(rolloff):
    """Mean square of the time derivative of a raised-cosine signal, in symbol periods, for unit power."""
    f = np.linspace(0.0, (1 + rolloff) / 2, 20001)
    edge = (1 - rolloff) / 2
    shape = np.where(f <= edge, 1.0, 0.5 * (1 + np.cos(np.pi / rolloff * (f - edge))))
    return (2 * np.pi) ** 2 * np.trapezoid(f ** 2 * shape, f) / np.trapezoid(shape, f)


def read_timing(path):
    rows = np.loadtxt(path, comments="#", dtype=np.int64, ndmin=2)
    return rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3]


def stretches(mask):
    """Start and end (exclusive) of every run of True."""
    edges = np.flatnonzero(np.diff(np.concatenate([[0], mask.astype(np.int8), [0]])))
    return list(zip(edges[::2], edges[1::2]))


def measure(spc, nfft, mod, seed, ppm, superframes):
    tag = f"jitter_p{spc}_n{nfft}_{mod}_ppm{ppm}_s{seed}"
    vec = os.path.join(BUILD, "model_test", tag)
    args = ["--mod", mod] + EXAMPLE_ARGS + ["--ppm", str(ppm), "--superframes", str(superframes), "--spc", str(spc),
                                           "--seed", str(seed), "--out", vec]
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + args, check=True,
                   stdout=subprocess.DEVNULL)
    run = vec + "_model"
    trace = run + ".timing"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(nfft),
                    "--mod", str(MOD_CODE[mod]), "--cd-span", str(8 * EXAMPLE_SPAN), "--pilots", "--timing", trace],
                   check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    clear, locked, _ = read_status(run)
    clock, state, mu, step = read_timing(trace)
    step = np.where(step >= 32768, step - 65536, step)

    # Position of each word's first output on the ADC's sample grid, then in transmitted samples. Every ADC beat
    # of these vectors is valid, so the word of a clock belongs to the ADC beat a fixed latency earlier.
    ratio = 1.0 + ppm * 1e-6
    position = (2 * spc * clock.astype(np.float64) + mu / 32768.0) / ratio
    phase = position - np.floor(position)
    window = max(1, SMOOTH_SYMBOLS // spc)
    errors, fast, walks, drifts = [], [], [], []
    for start, end in stretches(state == ST_LOCKED):
        if end - start < 2 * window:
            continue
        part = np.unwrap(phase[start:end] * 2 * np.pi) / (2 * np.pi)
        part -= part.mean()
        slow = np.convolve(part, np.ones(window) / window, mode="valid")
        errors.append(part)
        fast.append(part[window // 2:window // 2 + len(slow)] - slow)
        walks.append(float(slow.max() - slow.min()))
        beats = np.arange(len(part))
        drifts.append(abs(float(np.polyfit(beats, part, 1)[0])) * len(part))
    used = sum(len(p) for p in errors)
    words = state == ST_LOCKED
    mean_step = float(step[words].mean()) if words.any() else float("nan")
    if not errors:
        return dict(tag=tag, spc=spc, nfft=nfft, mod=mod, seed=seed, ppm=ppm, clear=clear, locked=locked,
                    symbols=0, mean_step=mean_step)
    rms = float(np.sqrt(np.mean(np.concatenate(errors) ** 2)))
    rms_fast = float(np.sqrt(np.mean(np.concatenate(fast) ** 2)))

    # SNR of the error that a timing offset leaves on a raised-cosine signal, and its penalty at the vector's
    # Es/N0 and at the BER target's. The whole error bounds it from above (an equalizer that follows none of
    # it), the part above 4,096 symbols from below (one that follows everything slower).
    result = dict(tag=tag, spc=spc, nfft=nfft, mod=mod, seed=seed, ppm=ppm, clear=clear, locked=locked,
                  symbols=used * spc, stretches=len(errors), mean_step=mean_step, rms=rms, rms_fast=rms_fast,
                  walk=max(walks), drift=max(drifts), esn0=header["esn0_db"], esn0_target=header["esn0_theory_db"])
    for name, value in (("all", rms), ("fast", rms_fast)):
        jitter_snr = 1.0 / (derivative_power(ROLLOFF) * (value / 2) ** 2)
        result[f"snr_{name}"] = 10 * math.log10(jitter_snr)
        result[f"penalty_{name}"] = [10 * math.log10(1 + 10 ** (header[key] / 10) / jitter_snr)
                                     for key in ("esn0_db", "esn0_theory_db")]
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sizes", default="64:256,8:128", help="P:N pairs")
    parser.add_argument("--mods", default="16qam,64qam")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--ppm", type=int, default=500)
    parser.add_argument("--superframes", type=int, default=80)
    args = parser.parse_args()
    jobs = []
    for size in args.sizes.split(","):
        spc, nfft = (int(v) for v in size.split(":"))
        for mod in args.mods.split(","):
            for seed in (int(s) for s in args.seeds.split(",")):
                jobs.append((spc, nfft, mod, seed, args.ppm, args.superframes))
    with multiprocessing.Pool(2) as pool:
        results = pool.starmap(measure, jobs)
    checker = Checker("model_ted_jitter")
    expected = args.ppm * 1e-6 * (1 << 21)
    for r in results:
        label = f"P={r['spc']} N={r['nfft']} {r['mod']} seed {r['seed']} +{r['ppm']} ppm"
        enough = r["symbols"] >= MIN_LOCKED_SYMBOLS
        limit = STEP_TOLERANCE * (expected if expected else 500e-6 * (1 << 21))
        pulled = abs(r["mean_step"] - expected) <= limit
        if not enough:
            checker.check(label, False, f"LOCKED at clock {r['locked']}, only {r['symbols']} symbols in LOCKED "
                                        f"stretches of {2 * SMOOTH_SYMBOLS} or more, {MIN_LOCKED_SYMBOLS} needed")
            continue
        checker.check(label, pulled,
                      f"{r['symbols']} symbols in LOCKED ({r['stretches']} stretches), mean step "
                      f"{r['mean_step']:.1f} for {expected:.1f}; phase error {r['rms']:.4f} sample RMS, "
                      f"{r['rms_fast'] / 2:.4f} symbol RMS above {SMOOTH_SYMBOLS} symbols, walk "
                      f"{r['walk']:.3f} sample peak to peak, drift {r['drift']:.3f} sample; jitter SNR "
                      f"{r['snr_all']:.1f} dB (all) and {r['snr_fast']:.1f} dB (fast), penalty "
                      f"{r['penalty_all'][0]:.3f} and {r['penalty_fast'][0]:.3f} dB at {r['esn0']:.2f} dB, "
                      f"{r['penalty_all'][1]:.3f} and {r['penalty_fast'][1]:.3f} dB at the BER target's "
                      f"{r['esn0_target']:.2f} dB")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
