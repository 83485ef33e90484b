#!/usr/bin/env python3
"""Decision-quality measure in FRAME per modulation, on converged and on fully mixed outputs."""
import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time

import numpy as np

from common import BUILD, main_guard, read_status
from check_accuracy import MODS, ROOT, channel

sys.path.insert(0, os.path.join(ROOT, "model"))
import chan  # noqa: E402

FRAME = 7
PERCENTILES = (1, 10, 50, 90, 99)
SPAN_EIGHTHS = 8 * 48
# DQ_ENTER 0 holds FRAME to its timeout, so every attempt gives a whole FRAME of samples
HOLD_FRAME = 0 | 65535 << 16
DUMP_EVERY = 16
# eq_conv of the copy with the flag forced: every F passes and the run must be this long
FORCED_RUN = 512
# FRAME at the reset thresholds lasts some 200 clocks at P=64 before sync lets it pass
EARLY = 256

CONVERGED = [(mod, margin) for mod in ("qpsk", "16qam", "64qam") for margin in (3.0, 0.0, -6.0)]
MIXED = [(mod, margin) for mod in ("qpsk", "16qam", "64qam") for margin in (10.0, 0.0)]


def patch(path, old, new):
    with open(path) as handle:
        text = handle.read()
    if text.count(old) != 1:
        raise SystemExit(f"FAIL the copy of {os.path.basename(path)} does not hold exactly one '{old}'")
    with open(path, "w") as handle:
        handle.write(text.replace(old, new))


def build_copy(folder):
    """The model in a copy whose eq_conv can be forced by DVK_FORCE_CONV and whose quality dump is denser.
    Without DVK_FORCE_CONV the copy acts as the model does."""
    source = os.path.join(folder, "model")
    shutil.rmtree(source, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "model"), source)
    mup = os.path.join(source, "dvk_mup.h")
    patch(mup, "out.eq_conv = count_ == 64;", "out.eq_conv = count_ == conv_run();")
    patch(mup, "std::min(64, base + 1)", "std::min(conv_run(), base + 1)")
    patch(mup, "counts_.push_back({count_clock, metric_, thresholds[update.algorithm - 1][mod], load});",
          "counts_.push_back({count_clock, metric_, std::getenv(\"DVK_FORCE_CONV\") ? 32767 : "
          "thresholds[update.algorithm - 1][mod], load});")
    patch(mup, "  TapSet<V> port() const {",
          "  static int conv_run() { return std::getenv(\"DVK_FORCE_CONV\") ? %d : 64; }\n\n"
          "  TapSet<V> port() const {" % FORCED_RUN)
    patch(os.path.join(source, "dvk_model.cc"), "clock % 64 == 0", f"clock % {DUMP_EVERY} == 0")
    binary = os.path.join(folder, "dvk_model")
    command = ["g++", "-std=c++17", "-O2", "-I" + source, os.path.join(source, "dvk_model.cc"),
               os.path.join(source, "dvk_model_lib.cc"), "-o", binary]
    subprocess.run(command, check=True)
    return binary


def capture_run(arguments):
    """chan.py's run with a 20-bit ADC and no noise, returning the tributaries in levels and the header."""
    captured = {}
    original_bits, original_write = chan.ADC_BITS, chan.write_adc
    chan.ADC_BITS = 20

    def keep(path, codes, valid, beat):
        captured["codes"], captured["valid"], captured["beat"] = codes, valid, beat

    chan.write_adc = keep
    try:
        header = chan.run(chan.parse_args(arguments))
    finally:
        chan.ADC_BITS, chan.write_adc = original_bits, original_write
    return captured["codes"] * header["adc_lsb_per_level"], captured["valid"], captured["beat"], header


def mixed_vector(vec, mod, margin, superframes, spc):
    """Two transmissions of the example channel summed at equal power, the second 45 degrees on in phase, so
    that each received polarization carries two independent streams and no 2x2 equalizer can separate them.
    The laser linewidth is left out, because both must share one carrier."""
    base = channel(mod, margin, superframes, spc)
    base[base.index("--linewidth") + 1] = "0"
    clip = float(base[base.index("--clip") + 1])
    base[base.index("--clip") + 1] = "0"
    first, valid, beat, header = capture_run(base + ["--no-noise", "--out", vec])
    second_args = list(base)
    second_args[second_args.index("--seed") + 1] = "12"
    second, _, _, _ = capture_run(second_args + ["--no-noise", "--phase0", "45", "--out", vec + "_second"])
    shutil.rmtree(vec + "_second", ignore_errors=True)

    rng = np.random.default_rng(5)
    trib = (first + second) / np.sqrt(2)
    trib += rng.normal(0.0, np.sqrt(header["noise_var_per_level2"] / 2), trib.shape)
    full_scale = np.quantile(np.abs(trib).ravel(), 1 - clip)
    lsb = full_scale / (2 ** (chan.ADC_BITS - 1) - 1)
    codes = np.clip(np.round(trib / lsb), -(2 ** (chan.ADC_BITS - 1)), 2 ** (chan.ADC_BITS - 1) - 1).astype(np.int64)
    chan.write_adc(os.path.join(vec, "adc.txt"), codes, valid, beat)
    header["clipped_fraction"] = float(np.mean(np.abs(trib) > full_scale))
    header["mixed"] = "two transmissions summed, seeds 11 and 12, the second at +45 degrees"
    with open(os.path.join(vec, "header.json"), "w") as handle:
        json.dump(header, handle, indent=1)
    return header


def measure(job):
    kind, mod, margin, superframes, spc, nfft, folder, binary, forced = job
    vec = os.path.join(folder, f"{kind}_{mod}_{margin:+g}")
    began = time.time()
    if kind == "mixed":
        header = mixed_vector(vec, mod, margin, superframes, spc)
    else:
        subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] +
                       channel(mod, margin, superframes, spc) + ["--out", vec], check=True, stdout=subprocess.DEVNULL)
        with open(os.path.join(vec, "header.json")) as handle:
            header = json.load(handle)
    run = vec + "_model"
    quality = run + "_quality.txt"
    env = dict(os.environ)
    if forced:
        env["DVK_FORCE_CONV"] = "1"
    command = [binary, "--vec", vec, "--out", run, "--nfft", str(nfft), "--mod", str(MODS[mod]),
               "--cd-span", str(SPAN_EIGHTHS), "--frm-checks", "--pilots", "--quality", quality,
               "--dq-thr", str(HOLD_FRAME)]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL, env=env)
    _, _, states = read_status(run)
    rows = np.loadtxt(quality, comments="#", dtype=np.int64, ndmin=2)
    # clocks since the visit to FRAME began, for each sample in FRAME
    in_frame = rows[:, 1] == FRAME
    entry = np.maximum.accumulate(np.where(in_frame & ~np.concatenate([[False], in_frame[:-1]]), rows[:, 0], 0))
    keep = in_frame & (rows[:, 2] == 1)
    frame = rows[keep, 3]
    since = (rows[:, 0] - entry)[keep]
    visits = sum(1 for a, b in zip(states, states[1:]) if b == FRAME and a != FRAME)
    result = {"kind": kind, "mod": mod, "margin": margin, "esn0": header["esn0_db"], "forced": forced,
              "visits": visits, "samples": int(frame.size), "levels": frame.tolist(), "since": since.tolist(),
              "states": states[:40],
              "clipped": header["clipped_fraction"], "seconds": round(time.time() - began)}
    shutil.rmtree(run, ignore_errors=True)
    shutil.rmtree(vec, ignore_errors=True)
    os.remove(quality)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--superframes", type=int, default=64)
    parser.add_argument("--cases", default="converged,mixed")
    parser.add_argument("--only", default="", help="comma list of mod:margin to run, all when empty")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(BUILD, "dq_survey", "results.json"))
    args = parser.parse_args()
    folder = os.path.join(BUILD, "dq_survey")
    os.makedirs(folder, exist_ok=True)
    binary = build_copy(folder)
    jobs = []
    for kind in args.cases.split(","):
        for mod, margin in (CONVERGED if kind == "converged" else MIXED):
            if args.only and f"{mod}:{margin:g}" not in args.only.split(","):
                continue
            # the CMA thresholds let converged QPSK through only at 3 dB above the target's SNR
            # 16QAM's are set for 1 dB below it
            forced = kind == "mixed" or (mod == "qpsk" and margin < 3) or margin < -1
            jobs.append((kind, mod, margin, args.superframes, args.spc, args.nfft, folder, binary, forced))
    results = []
    if os.path.exists(args.out):
        with open(args.out) as handle:
            results = json.load(handle)
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(measure, jobs):
            levels = np.array(result["levels"])
            spread = " ".join(f"{np.percentile(levels, p):.0f}" for p in PERCENTILES) if levels.size else "--"
            early = levels[np.array(result["since"]) < EARLY] if levels.size else levels
            early_spread = f"{early.min()}-{early.max()} ({early.size})" if early.size else "--"
            print(f"{result['kind']:9s} {result['mod']:5s} {result['margin']:+5g} dB Es/N0 {result['esn0']:6.2f}"
                  f"{' forced' if result['forced'] else '       '} FRAME visits {result['visits']:2d} samples "
                  f"{result['samples']:4d} percentiles {PERCENTILES}: {spread} max "
                  f"{levels.max() if levels.size else '--'}, first {EARLY} clocks {early_spread}, states "
                  f"{' '.join(str(s) for s in result['states'][:16])} ({result['seconds']} s)")
            sys.stdout.flush()
            results = [r for r in results if (r["kind"], r["mod"], r["margin"]) !=
                       (result["kind"], result["mod"], result["margin"])] + [result]
            with open(args.out, "w") as handle:
                json.dump(results, handle)
    return 0


if __name__ == "__main__":
    sys.exit(main_guard(main))
