#!/usr/bin/env python3
"""Whole model chain on channel vectors: LOCKED within 2^19 symbols of loss of signal clearing, and the blind scan."""
import argparse
import multiprocessing
import os
import subprocess
import sys

import numpy as np

from common import BUILD, SPC, Checker, main_guard, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
NFFT = 128
SPAN = 16
BUDGET = 1 << 19
CD_SCAN = 2
ST_SIGNAL, ST_CD_SCAN = 1, 2
CAUSE_CD_FAIL = 6
NOISE_CLOCKS = 24000


def noise_vector(path, seed):
    """ADC beats of white Gaussian noise: the signal level clears LOS, but there is no clock tone."""
    rng = np.random.default_rng(seed)
    lanes = 2 * SPC
    os.makedirs(path, exist_ok=True)
    codes = np.clip(np.round(rng.normal(0.0, 24.0, (NOISE_CLOCKS, 4, lanes))), -128, 127).astype(np.int64) & 0xFF
    with open(os.path.join(path, "header.json"), "w") as handle:
        handle.write(f'{{"spc": {SPC}, "clocks": {NOISE_CLOCKS}}}\n')
    with open(os.path.join(path, "adc.txt"), "w") as handle:
        for beat in codes:
            fields = ["".join(f"{code:02x}" for code in reversed(tributary.tolist())) for tributary in beat]
            handle.write("1 " + " ".join(fields) + "\n")


def scan_without_tone(checker):
    """Blind scan on noise: CD_FAIL, and the sequencer falls back to SIGNAL with that cause."""
    vec = os.path.join(BUILD, "model_test", "noise_vec")
    noise_vector(vec, 7)
    run = vec + "_model"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", "32",
                    "--cd-mode", str(CD_SCAN)], check=True, stdout=subprocess.DEVNULL)
    rows = read_rows(run)
    states = [r[1] for r in rows]
    left = next((i for i in range(1, len(rows)) if states[i - 1] == ST_CD_SCAN and states[i] != ST_CD_SCAN), None)
    cause = None
    if left is not None:
        read = next((r for r in rows[left:] if r[10] != 0), None)
        cause = None if read is None else (read[10] >> 12) & 15
    checker.check("scan without tone", left is not None and states[left] == ST_SIGNAL and cause == CAUSE_CD_FAIL,
                  f"CD_SCAN left at clock {rows[left][0] if left else None} to state "
                  f"{states[left] if left else None}, STATUS cause {cause}")


def read_rows(run):
    rows = []
    with open(os.path.join(run, "status.txt")) as handle:
        for line in handle:
            if not line.startswith("#"):
                rows.append([int(v) for v in line.split()])
    return rows


# the customer's example channel of the acq test, with its span of 48 symbols
EXAMPLE_ARGS = ["--mod", "64qam", "--snr-at-ber", "2e-2", "--margin", "3", "--fo", "2e9", "--linewidth", "200e3",
                "--ppm", "500", "--clip", "0.01", "--cd", "48", "--dgd", "2", "--sop-rate", "1e-5"]
EXAMPLE_SPAN = 48
# the scan's share of the acquisition budget, 3,000 clocks at P=64
SCAN_SHARE = 3000 * 64
SCAN_TOLERANCE = 16


def scan_example(spc, nfft, seed, offset):
    """Blind scan on the example channel: time in CD_SCAN and the span it leaves with."""
    vec = os.path.join(BUILD, "model_test", f"scan_vec_p{spc}_s{seed}")
    clocks = SCAN_SHARE // spc + 512
    args = [a if a != "2e9" else str(offset) for a in EXAMPLE_ARGS]
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + args +
                   ["--symbols", str(clocks * spc), "--spc", str(spc), "--seed", str(seed), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(nfft),
                    "--mod", "2", "--cd-mode", str(CD_SCAN)], check=True, stdout=subprocess.DEVNULL)
    rows = read_rows(run)
    enter = next((i for i, r in enumerate(rows) if r[1] == ST_CD_SCAN), None)
    leave = None if enter is None else next((i for i in range(enter, len(rows)) if rows[i][1] != ST_CD_SCAN), None)
    if enter is None or leave is None:
        return seed, offset, None, None, None
    return seed, offset, rows[leave][0] - rows[enter][0], rows[leave][1], rows[leave][9]


# seeds of the acquisition target, with offsets spread over -4.8 to +4.8 GHz
SCAN_SEEDS = [(seed, 2.4e9 * (seed % 5 - 2)) for seed in range(1, 21)]


def scan_sweep(checker, spc, nfft):
    share = SCAN_SHARE // spc
    with multiprocessing.Pool(4) as pool:
        results = pool.starmap(scan_example, [(spc, nfft, seed, offset) for seed, offset in SCAN_SEEDS])
    found = 0
    longest = 0
    for seed, offset, took, state, span in results:
        ok = took is not None and took <= share and state == 3 and abs(span - 8 * EXAMPLE_SPAN) <= SCAN_TOLERANCE
        found += ok
        longest = max(longest, took or 0)
        detail = "the scan never ended" if took is None else (
            f"CD_SCAN for {took} clocks, left to state {state} with CD_EST {span / 8:+.3f} symbols")
        print(f"{'ok  ' if ok else 'miss'} P={spc} N={nfft} seed {seed} offset {offset / 1e9:+.1f} GHz: {detail}")
    checker.check(f"scan P={spc} N={nfft}", found == len(results),
                  f"{found} of {len(results)} seeds found {EXAMPLE_SPAN:+d} symbols within {SCAN_TOLERANCE // 8} "
                  f"and the {share}-clock share, longest scan {longest} clocks ({longest * spc} symbols)")


MOD_CODE = {"qpsk": "0", "16qam": "1", "64qam": "2"}


def lock_example(spc, nfft, seed, offset, mod="64qam"):
    """Whole acquisition on the example channel with the blind scan: LOCKED clock after LOS clears."""
    vec = os.path.join(BUILD, "model_test", f"lock_vec_p{spc}_{mod}_s{seed}")
    args = [a if a != "2e9" else str(offset) for a in EXAMPLE_ARGS]
    args[args.index("--mod") + 1] = mod
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + args +
                   ["--symbols", str(BUDGET + 16384), "--spc", str(spc), "--seed", str(seed), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(nfft),
                    "--mod", MOD_CODE[mod], "--cd-mode", str(CD_SCAN)], check=True, stdout=subprocess.DEVNULL)
    clear, locked, states = read_status(run)
    spans = [r[9] for r in read_rows(run) if r[1] == 3]
    return seed, offset, clear, locked, states.count(ST_CD_SCAN), spans


def lock_sweep(checker, spc, nfft, mod="64qam", jobs=4):
    with multiprocessing.Pool(jobs) as pool:
        results = pool.starmap(lock_example, [(spc, nfft, seed, offset, mod) for seed, offset in SCAN_SEEDS])
    within = 0
    times = []
    for seed, offset, clear, locked, scans, spans in results:
        took = None if clear is None or locked is None else (locked - clear) * spc
        ok = took is not None and took <= BUDGET
        within += ok
        if took is not None:
            times.append(took)
        tried = " ".join(f"{s / 8:+.3f}" for s in dict.fromkeys(spans))
        detail = "no LOCKED in the vector" if took is None else f"LOCKED {took} symbols after LOS clears"
        print(f"{'ok  ' if ok else 'miss'} P={spc} N={nfft} {mod} seed {seed} offset {offset / 1e9:+.1f} GHz: "
              f"{detail}, {scans} entries to CD_SCAN, spans left with {tried}")
    checker.check(f"lock P={spc} N={nfft} {mod}", within == len(results),
                  f"{within} of {len(results)} seeds LOCKED within {BUDGET} symbols, {len(results) - len(times)} "
                  f"never, latest of the others {max(times, default=0)} symbols")


# ADC clock offsets at the product size, on the example channel with its span set and on the acquisition
# target's channel (the BER target's SNR plus 3 dB and the clock offset alone)
TARGET_ARGS = ["--mod", "64qam", "--snr-at-ber", "2e-2", "--margin", "3"]
PPM_RUNS = [("example", ppm, seed) for ppm in (0, 500, 1000) for seed in (1, 2, 3)] + \
    [("target", ppm, seed) for ppm in (500, 1000) for seed in (11, 12)]


def ppm_example(channel, ppm, seed):
    vec = os.path.join(BUILD, "model_test", f"ppm_vec_{channel}_{ppm}_s{seed}")
    args = list(EXAMPLE_ARGS) if channel == "example" else TARGET_ARGS + ["--ppm", "0"]
    args[args.index("--ppm") + 1] = str(ppm)
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + args +
                   ["--symbols", str(BUDGET + 16384), "--spc", "64", "--seed", str(seed), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    span = 8 * EXAMPLE_SPAN if channel == "example" else 0
    trace = run + ".timing"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", "256",
                    "--mod", "2", "--cd-span", str(span), "--pilots", "--timing", trace], check=True,
                   stdout=subprocess.DEVNULL)
    clear, locked, states = read_status(run)
    return channel, ppm, seed, clear, locked, states, pull_in(trace, ppm)


def pull_in(trace, ppm):
    """Words from the first in TIMING until the mean step of 64 words stays within 5 % of the channel's, up to
    the first return to a state before TIMING."""
    rows = np.loadtxt(trace, comments="#", dtype=np.int64, ndmin=2)
    start = int(np.argmax(rows[:, 1] == 3))
    stopped = np.flatnonzero(rows[start:, 1] < 3)
    end = start + int(stopped[0]) if len(stopped) else len(rows)
    expected = ppm * 1e-6 * (1 << 21)
    mean = np.convolve(rows[start:end, 3], np.ones(64) / 64, mode="valid")
    off = np.flatnonzero(np.abs(mean - expected) > 0.05 * max(expected, 500e-6 * (1 << 21)))
    return 63 if len(off) == 0 else int(off[-1]) + 64


def ppm_sweep(checker):
    with multiprocessing.Pool(2) as pool:
        results = pool.starmap(ppm_example, PPM_RUNS)
    for channel, ppm, seed, clear, locked, states, words in results:
        took = None if clear is None or locked is None else (locked - clear) * 64
        ok = took is not None and took <= BUDGET
        detail = "no LOCKED in the vector" if took is None else f"LOCKED {took} symbols after LOS clears"
        checker.check(f"P=64 N=256 {channel} +{ppm} ppm seed {seed}", ok,
                      f"{detail}, step within 5 % from word {words} after TIMING, states visited "
                      f"{' '.join(str(s) for s in states[:12])}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scan", action="store_true", help="the blind scan on the example channel only")
    parser.add_argument("--lock", action="store_true", help="acquisition with the blind scan on the example channel")
    parser.add_argument("--product", action="store_true",
                        help="with --lock: P=64, N=256")
    parser.add_argument("--mods", default="qpsk,16qam,64qam", help="with --product")
    parser.add_argument("--jobs", type=int, default=2, help="with --product, runs at a time")
    parser.add_argument("--ppm", action="store_true", help="ADC clock offsets at P=64, N=256, span set")
    args = parser.parse_args()
    if args.ppm:
        checker = Checker("model_ppm_p64")
        ppm_sweep(checker)
        return checker.finish()
    if args.lock and args.product:
        checker = Checker("model_acq_p64")
        for mod in args.mods.split(","):
            lock_sweep(checker, 64, 256, mod, jobs=args.jobs)
        return checker.finish()
    if args.lock:
        checker = Checker("model_acq_scan")
        lock_sweep(checker, 8, 128)
        return checker.finish()
    if args.scan:
        checker = Checker("model_scan")
        scan_sweep(checker, 64, 256)
        scan_sweep(checker, 8, 128)
        return checker.finish()
    checker = Checker("model_acq")
    scan_without_tone(checker)
    vec = os.path.join(BUILD, "model_test", "acq_vec")
    symbols = BUDGET + 16384
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", "16qam", "--snr-at-ber", "2e-2",
                    "--margin", "3", "--cd", str(SPAN), "--ppm", "100", "--symbols", str(symbols), "--spc", str(SPC),
                    "--seed", "4", "--out", vec], check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(NFFT),
                    "--mod", "1", "--cd-span", str(8 * SPAN)], check=True)
    clear, locked, states = read_status(run)
    limit = None if clear is None else clear + BUDGET // SPC
    checker.check("acq locked", locked is not None and locked <= limit,
                  f"LOS clear at clock {clear}, LOCKED at {locked}, limit {limit}, states visited {states}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
