#!/usr/bin/env python3
"""Decision-quality figures on the example channel, and the DQ_THR defaults against them."""
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

import numpy as np

from common import BUILD, Checker, main_guard, read_status
from check_accuracy import LOCKED, MODS, ROOT, channel, make_vector
import stream_snr

FRAME = 7
# rows of the MUP chapter's table: modulation and margin in dB above the SNR of BER 2e-2
POINTS = [("16qam", 3.0), ("16qam", 0.0), ("64qam", 3.0), ("64qam", 0.0), ("64qam", -6.0)]
# D of the overview's constellation scale: a level of 1 sits at D
HALF_STEP = {"16qam": 57, "64qam": 28}
FIT = 64
# dq_level is in units of D^2 / 4096
PERCENTILES = (10, 90)


def reset_thresholds():
    """DQ_ENTER and DQ_COLLAPSE at reset, from the control unit's model."""
    with open(os.path.join(ROOT, "model", "dvk_ctl.h")) as handle:
        found = re.search(r"case SHADOW_DQ_THR: return (\d+) \| (\d+)u << 16;", handle.read())
    if not found:
        raise SystemExit("FAIL no reset value of DQ_THR in the control model")
    return int(found.group(1)), int(found.group(2))


def equalizer_gain(symbols, sent, mod, mask):
    """Mean magnitude of the least-squares gain per block of FIT symbols on the grid, carrier removed, where
    mask is set; 1.0 is the constellation's scale (a level of 1 at D)."""
    gains = []
    for pol, start, end, source, conj, offset in stream_snr.align(symbols, sent):
        received = symbols[pol, start:end]
        received = np.conj(received) if conj else received
        wanted = sent[source, start + offset:end + offset]
        received = received * np.exp(-1j * stream_snr.carrier(received * np.conj(wanted), FIT) *
                                     np.arange(len(received)))
        blocks = len(received) // FIT
        r = received[:blocks * FIT].reshape(blocks, FIT)
        w = wanted[:blocks * FIT].reshape(blocks, FIT)
        keep = mask[pol, start:start + blocks * FIT].reshape(blocks, FIT).all(axis=1)
        gain = np.abs(np.sum(r * np.conj(w), axis=1) / np.sum(np.abs(w) ** 2, axis=1)) / HALF_STEP[mod]
        gains += list(gain[keep])
    return float(np.mean(gains)) if gains else float("nan")


def measure(job):
    mod, margin, superframes, spc, nfft, folder, extra = job
    vec = os.path.join(folder, f"{mod}_{margin:+g}")
    began = time.time()
    make_vector(vec, channel(mod, margin, superframes, spc))
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    side = 1 << header["bits_per_dim"]
    energy = 2 * (side * side - 1) / 3
    run = vec + "_model"
    quality = run + "_quality.txt"
    result = {"esn0": header["esn0_db"]}
    try:
        command = [os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(nfft),
                   "--mod", str(MODS[mod]), "--cd-span", str(round(8 * header["params"]["cd"])), "--frm-checks",
                   "--pilots", "--quality", quality] + extra
        subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
        _, locked, states = read_status(run)
        result["locked"] = locked
        result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == LOCKED and b != LOCKED)
        rows = np.array([[int(v) for v in line.split()] for line in open(quality) if not line.startswith("#")])
        if rows.size == 0:
            raise RuntimeError("empty quality dump")
        for name, state in (("dq_frame", FRAME), ("dq_locked", LOCKED)):
            levels = rows[(rows[:, 1] == state) & (rows[:, 2] == 1), 3]
            result[name] = [float(np.percentile(levels, p)) for p in PERCENTILES] if levels.size else None
            result[name + "_count"] = int(levels.size)
        clocks, symbols = stream_snr.read_stream(os.path.join(run, "meq.txt"), spc, False)
        sent = stream_snr.read_sent(vec)
        state_of = rows[np.maximum(np.searchsorted(rows[:, 0], clocks, side="right") - 1, 0), 1]
        for name, state in (("frame_gain", FRAME), ("locked_gain", LOCKED)):
            mask = np.repeat(state_of == state, spc)[None, :].repeat(2, axis=0)
            result[name] = equalizer_gain(symbols, sent, mod, mask)
        if locked is not None:
            for unit, fit, derotate in (("meq", FIT, True), ("cpr", 1024, False)):
                clocks, symbols = stream_snr.read_stream(os.path.join(run, unit + ".txt"), spc, False)
                symbols = symbols[:, np.repeat(clocks >= locked, spc)]
                value, _ = stream_snr.snr(symbols, sent, stream_snr.align(symbols, sent), fit, energy, derotate)
                result[unit] = value
    except (OSError, RuntimeError, subprocess.CalledProcessError, ValueError) as error:
        result["error"] = f"{type(error).__name__}: {error}"
    finally:
        shutil.rmtree(run, ignore_errors=True)
        shutil.rmtree(vec, ignore_errors=True)
    return mod, margin, result, time.time() - began


def spread(pair):
    return "--" if pair is None else f"{pair[0]:.0f}-{pair[1]:.0f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--superframes", type=int, default=48)
    parser.add_argument("--eq-ctrl", type=int, help="EQ_CTRL written before ACQ_START (reset value when left out)")
    parser.add_argument("--dq-thr", nargs=2, type=int, metavar=("ENTER", "COLLAPSE"),
                        help="DQ_ENTER and DQ_COLLAPSE written before ACQ_START (reset values when left out)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--name", default="model_dq_figures")
    args = parser.parse_args()
    os.nice(5)
    checker = Checker(args.name)
    enter, collapse = reset_thresholds() if args.dq_thr is None else args.dq_thr
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    extra = [] if args.eq_ctrl is None else ["--eq-ctrl", str(args.eq_ctrl)]
    if args.dq_thr is not None:
        extra += ["--dq-thr", str(enter | collapse << 16)]
    print(f"{args.name}: P={args.spc}, N={args.nfft}, {args.superframes} superframes of the example channel, "
          f"MODE.PILOTS set, FRM checks on; dq_level sampled every 64 clocks with dq_valid, {PERCENTILES[0]}th to "
          f"{PERCENTILES[1]}th percentile; DQ_ENTER {enter}, DQ_COLLAPSE {collapse}"
          f"{' written before ACQ_START' if args.dq_thr else ' at reset'}")
    jobs = [(mod, margin, args.superframes, args.spc, args.nfft, folder, extra) for mod, margin in POINTS]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for mod, margin, result, took in pool.map(measure, jobs):
            label = f"{mod} {margin:+g} dB"
            if "error" in result:
                checker.check(f"{label} run", False, result["error"])
                continue
            snr = (f"LOCKED at clock {result['locked']}, left {result['exits']} times, MEQ {result['meq']:.2f} dB, "
                   f"CPR {result['cpr']:.2f} dB" if result["locked"] is not None else "no LOCKED")
            print(f"{label}: Es/N0 {result['esn0']:.2f} dB, {snr}; equalizer gain FRAME {result['frame_gain']:.3f}, "
                  f"LOCKED {result['locked_gain']:.3f}; dq FRAME {spread(result['dq_frame'])} "
                  f"({result['dq_frame_count']} samples), LOCKED {spread(result['dq_locked'])} "
                  f"({result['dq_locked_count']} samples) ({took:.0f} s)")
            sys.stdout.flush()
            # the gate must never stop an acquisition that reaches FRAME, and a held lock must not read as collapsed
            if result["dq_frame"] is not None:
                checker.check(f"{label} DQ_ENTER", result["dq_frame"][1] < enter,
                              f"FRAME 90th percentile {result['dq_frame'][1]:.0f} against DQ_ENTER {enter}")
            if result["dq_locked"] is not None and result["exits"] == 0:
                checker.check(f"{label} DQ_COLLAPSE", result["dq_locked"][1] < collapse,
                              f"LOCKED 90th percentile {result['dq_locked'][1]:.0f} against DQ_COLLAPSE {collapse}")
    shutil.rmtree(folder, ignore_errors=True)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
