#!/usr/bin/env python3
"""SNR of a pre-FEC BER of 2e-2 on the example channel, against the floating-point model and theory."""
import argparse
import concurrent.futures
import json
import math
import os
import shutil
import subprocess
import sys
import time

import numpy as np

from common import BUILD, Checker, Truth, main_guard, read_llr, read_status
from check_lock import CHANNEL, MODS, ROOT, summary_field

sys.path.insert(0, os.path.join(ROOT, "model"))
from chan import SF_LEN, esn0_for_ber, frame_kinds  # noqa: E402

TARGET_BER = 2e-2
MIN_BITS = 1 << 22
SPAN_EIGHTHS = 8 * 48
LOCKED = 9
# room for the lock ahead of the counted bits (17 to 27 superframes at P=64, 8 to 11 at P=8)
LOCK_SUPERFRAMES = 32
# a BER from which the sweep learns nothing of the curve's slope
COLLAPSED = 0.1
PAYLOAD_PER_SUPERFRAME = int(np.sum(frame_kinds() == 0))

# options of the example channel that --without leaves out, by impairment
IMPAIRMENTS = {
    "clip": ["--clip"],
    "cd": ["--cd"],
    "dgd": ["--dgd", "--sop-rate"],
    "phase": ["--fo", "--linewidth"],
    "ppm": ["--ppm"],
}

# runs a point can take: fixed or floating-point model, pilot-aided or blind phase recovery
RUNS = {
    "fixed_pilots": (False, True),
    "float_pilots": (True, True),
    "fixed_blind": (False, False),
    "float_blind": (True, False),
}


def channel(mod, margin, superframes, spc, without=(), seed=11):
    """chan.py arguments of the example channel with the impairments of without left out."""
    args = list(CHANNEL)
    dropped = [option for name in without for option in IMPAIRMENTS[name]]
    kept = []
    for option, value in zip(args[0::2], args[1::2]):
        if option == "--margin":
            value = f"{margin:g}"
        elif option == "--seed":
            value = str(seed)
        if option not in dropped:
            kept += [option, value]
    return ["--mod", mod] + kept + ["--superframes", str(superframes), "--spc", str(spc)]


def make_vector(vec, arguments):
    if os.path.exists(os.path.join(vec, "header.json")):
        return
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + arguments +
                   ["--out", vec], check=True, stdout=subprocess.DEVNULL)


def run_model(vec, out, mod, nfft, pilots, use_float, span=SPAN_EIGHTHS, extra=()):
    command = [os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", out,
               "--nfft", str(nfft), "--mod", str(MODS[mod]), "--cd-span", str(span), "--frm-checks"]
    command += (["--pilots"] if pilots else []) + (["--float"] if use_float else []) + list(extra)
    return subprocess.run(command, check=True, stdout=subprocess.PIPE, text=True).stdout


def llr_count(vec, run, spc, locked):
    """Payload bits and errors of the LLR output from the first LOCKED clock on.

    A payload bit that is erased, unaligned or otherwise left unscored counts
    as half an error, because the FEC sees an LLR of 0 for it. Positions in
    the superframe follow the frame starts of the output.
    """
    truth = Truth(vec)
    slot_bits = truth.slot_bits
    dump = read_llr(run, spc, locked)
    start, erased = dump.start, dump.erased
    beats = np.arange(len(start))
    starts = np.flatnonzero(start)
    if len(starts):
        last = np.searchsorted(starts, beats, side="right") - 1
        base = np.where(last >= 0, starts[np.maximum(last, 0)], starts[0])
    else:
        base = np.zeros_like(beats)
    at = ((beats - base)[:, None] * spc + np.arange(spc)[None, :]) % SF_LEN
    payload = np.broadcast_to((frame_kinds()[at] == 0)[:, None, :], erased.shape)
    total = int(payload.sum()) * slot_bits
    erased_bits = int((payload & erased).sum()) * slot_bits

    scored = truth.score(dump, slips=False)
    counted = min(scored["payload_bits"], total)
    errors = (scored["ber"] * scored["payload_bits"] if scored["payload_bits"] else 0.0) + 0.5 * (total - counted)
    return {"bits": total, "errors": errors, "ber": errors / total if total else float("nan"),
            "erased": erased_bits / total if total else float("nan"), "unaligned": scored["unaligned"],
            "unscored": (total - counted - erased_bits) / total if total else float("nan")}


def measure(job):
    """One channel point: the vector, then each run asked for, scored and cleaned up."""
    mod, margin, runs, spc, nfft, without, folder, keep = job
    slot_bits = 2 * (MODS[mod] + 1)
    superframes = math.ceil(MIN_BITS / (PAYLOAD_PER_SUPERFRAME * 2 * slot_bits)) + LOCK_SUPERFRAMES
    vec = os.path.join(folder, f"{mod}_{margin:+.2f}")
    began = time.time()
    make_vector(vec, channel(mod, margin, superframes, spc, without))
    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    results = {}
    for name in runs:
        use_float, pilots = RUNS[name]
        run = f"{vec}_{name}"
        result = {"name": name, "esn0": header["esn0_db"], "margin": margin, "superframes": superframes}
        try:
            summary = run_model(vec, run, mod, nfft, pilots, use_float, 0 if "cd" in without else SPAN_EIGHTHS)
            if summary_field(summary, "slips confirmed ") is None:
                raise RuntimeError(f"no check counts in the model's summary: {summary.strip()}")
            _, locked, states = read_status(run)
            result["locked"] = locked
            result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == LOCKED and b != LOCKED)
            if locked is not None:
                result.update(llr_count(vec, run, spc, locked))
        except (OSError, RuntimeError, SystemExit, subprocess.CalledProcessError, ValueError) as error:
            result["error"] = f"{type(error).__name__}: {error}"
        finally:
            if not keep:
                shutil.rmtree(run, ignore_errors=True)
        results[name] = result
    return mod, margin, results, time.time() - began


class Curve:
    """BER against the SNR offset of one modulation and run, on a grid of step dB."""

    def __init__(self, mod, name, step, low, high):
        self.mod, self.name, self.step, self.low, self.high = mod, name, step, low, high
        self.points = {}

    def ber(self, k):
        # a point without LOCKED or without a count stands for a collapsed output in the sweep
        result = self.points[k]
        return result.get("ber", 0.5) if result.get("locked") is not None else 0.5

    def bracket(self):
        # the highest crossing, because a lock lost at one point can cross 2e-2 twice
        for k in sorted(self.points, reverse=True):
            if k + 1 in self.points and self.ber(k) > TARGET_BER >= self.ber(k + 1):
                return k
        return None

    def wanted(self, theory):
        """Grid points to measure next, or an empty list when bracketed or out of range."""
        if self.bracket() is not None or not self.points:
            return []
        above = [k for k in self.points if self.ber(k) > TARGET_BER]
        below = [k for k in self.points if self.ber(k) <= TARGET_BER]
        if above and below and max(above) < min(below):
            low, high = max(above), min(below)
            lb, hb = math.log(self.ber(low)), math.log(self.ber(high))
            guess = low + (high - low) * (lb - math.log(TARGET_BER)) / (lb - hb)
            picks = {min(max(math.floor(guess), low), high - 1), min(max(math.floor(guess) + 1, low + 1), high)}
            return sorted(k for k in picks if k not in self.points)
        if above and below:
            # not monotonic: fill in next to the highest point above the target
            k = max(above) + 1
            return [k] if k not in self.points and k <= self.high else []
        # One side only: the theory curve shifted by the measured penalty gives
        # the guess, at most 2 dB away. A collapsed output says nothing about
        # the slope, so the sweep then goes to the end of its range.
        k = max(self.points) if above else min(self.points)
        if above and self.ber(k) >= COLLAPSED:
            return [self.high] if self.high not in self.points else []
        penalty = self.points[k]["esn0"] - esn0_for_ber(min(max(self.ber(k), 1e-7), COLLAPSED), self.mod)
        guess = (theory + penalty - self.points[k]["esn0"]) / self.step + k
        reach = round(2.0 / self.step)
        guess = min(max(guess, k - reach), k + reach)
        if above:
            picks = {max(math.floor(guess), k + 1), max(math.floor(guess) + 1, k + 1)}
        else:
            picks = {min(math.floor(guess), k - 1), min(math.floor(guess) + 1, k - 1)}
        picks = {min(max(p, self.low), self.high) for p in picks}
        return sorted(p for p in picks if p not in self.points)

    def required(self):
        """SNR of the target BER by interpolation of log BER, or None."""
        k = self.bracket()
        if k is None:
            return None
        a, b = self.points[k], self.points[k + 1]
        la, lb = math.log(self.ber(k)), math.log(self.ber(k + 1))
        return a["esn0"] + (b["esn0"] - a["esn0"]) * (la - math.log(TARGET_BER)) / (la - lb)


def point_line(mod, result):
    head = f"{mod:5s} {result['name']:12s} Es/N0 {result['esn0']:6.2f} dB ({result['margin']:+.2f})"
    if "error" in result:
        return f"{head}  run failed: {result['error']}"
    if result.get("locked") is None:
        return f"{head}  no LOCKED"
    return (f"{head}  BER {result['ber']:.3e}  erased {result['erased']:.2%}  unscored {result['unscored']:.2%}  "
            f"{result['bits']} bits from LOCKED at clock {result['locked']}, left {result['exits']} times, "
            f"{result['unaligned']} unerased symbols unaligned")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam,64qam")
    parser.add_argument("--runs", default="fixed_pilots,float_pilots,fixed_blind",
                        help="runs of each point, from " + ",".join(RUNS))
    parser.add_argument("--spc", type=int, default=64)
    parser.add_argument("--nfft", type=int, default=256)
    parser.add_argument("--without", default="", help="impairments left out of the example channel, from " +
                        ",".join(IMPAIRMENTS) + "; the result is then no measurement of the target")
    parser.add_argument("--step", type=float, default=0.25, help="grid step in dB")
    parser.add_argument("--start", type=float, default=0.5, help="first point, in dB above theory")
    parser.add_argument("--high", type=float, default=6.0, help="last point the sweep may take, in dB above theory")
    parser.add_argument("--low", type=float, default=-0.5, help="first point the sweep may take, in dB above theory")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--keep", action="store_true", help="keep the vectors and the model's dumps")
    parser.add_argument("--name", default="accuracy")
    args = parser.parse_args()
    if args.step > 0.25:
        raise SystemExit("FAIL the sweep step must be 0.25 dB or less")
    without = [name for name in args.without.split(",") if name]
    unknown = [name for name in without if name not in IMPAIRMENTS]
    if unknown:
        raise SystemExit(f"FAIL unknown impairments {unknown}")
    mods, runs = args.mods.split(","), args.runs.split(",")
    if any(mod not in MODS or mod == "qpsk" for mod in mods) or any(name not in RUNS for name in runs):
        raise SystemExit("FAIL unknown modulation or run")
    # every run of the sweep, the model's and the scoring, at a lower priority
    os.nice(5)
    checker = Checker(args.name)
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    print(f"{args.name}: P={args.spc}, N={args.nfft}, example channel"
          f"{' without ' + ','.join(without) if without else ''}, "
          f"CD_SPAN {0 if 'cd' in without else SPAN_EIGHTHS}, FRM checks on, "
          f"sweep step {args.step} dB, at least {MIN_BITS} payload bits a point from the first LOCKED on")

    theory = {mod: esn0_for_ber(TARGET_BER, mod) for mod in mods}
    curves = {(mod, name): Curve(mod, name, args.step, round(args.low / args.step), round(args.high / args.step))
              for mod in mods for name in runs}
    first = round(args.start / args.step)
    wanted = {(mod, first): set(runs) for mod in mods}
    began = time.time()
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        while wanted:
            jobs = [(mod, k * args.step, sorted(names), args.spc, args.nfft, without, folder, args.keep)
                    for (mod, k), names in sorted(wanted.items())]
            for mod, margin, results, took in pool.map(measure, jobs):
                k = round(margin / args.step)
                for name, result in results.items():
                    curves[(mod, name)].points[k] = result
                    print(point_line(mod, result) + f"  ({took:.0f} s for the point)")
                    if "error" in result:
                        checker.check(f"{mod} {name} {margin:+.2f} dB run", False, result["error"])
                    elif result.get("locked") is None:
                        checker.check(f"{mod} {name} {margin:+.2f} dB locked", False, "the model never reached LOCKED")
                    elif result["bits"] < MIN_BITS:
                        checker.check(f"{mod} {name} {margin:+.2f} dB length", False,
                                      f"{result['bits']} payload bits from LOCKED on, {MIN_BITS} needed")
                sys.stdout.flush()
            # vectors of a point stay until no curve of the modulation wants them again
            wanted = {}
            for (mod, name), curve in curves.items():
                for k in curve.wanted(theory[mod]):
                    wanted.setdefault((mod, k), set()).add(name)
    if not args.keep:
        shutil.rmtree(folder, ignore_errors=True)

    print(f"\n{args.name} summary (SNR is Es/N0 per polarization for a payload BER of {TARGET_BER:g}, "
          f"{(time.time() - began) / 60:.0f} minutes on {args.jobs} processes)")
    print(f"{'mod':6s} {'theory':>7s}  " + "  ".join(f"{name:>21s}" for name in runs) + "  float-fixed gap")
    for mod in mods:
        needed = {name: curves[(mod, name)].required() for name in runs}
        cells = [f"{'--':>21s}" if needed[name] is None else
                 f"{needed[name]:7.2f} dB ({needed[name] - theory[mod]:+.2f})" for name in runs]
        gaps = []
        for mode in ("pilots", "blind"):
            fixed, floating = needed.get("fixed_" + mode), needed.get("float_" + mode)
            gaps.append(f"{mode} {fixed - floating:+.2f}" if fixed is not None and floating is not None else
                        f"{mode} --")
        print(f"{mod:6s} {theory[mod]:7.2f}  " + "  ".join(cells) + "  " + ", ".join(gaps))

    # the target: pilot-aided mode, as the customer's firmware sets it
    for mod in mods:
        fixed = curves[(mod, "fixed_pilots")].required() if "fixed_pilots" in runs else None
        floating = curves[(mod, "float_pilots")].required() if "float_pilots" in runs else None
        checker.check(f"{mod} against theory", fixed is not None and fixed - theory[mod] <= 1.0,
                      "no crossing of 2e-2 within the sweep" if fixed is None else
                      f"{fixed:.2f} dB, theory {theory[mod]:.2f} dB, penalty {fixed - theory[mod]:+.2f} dB "
                      f"(1.0 dB allowed)")
        checker.check(f"{mod} against the floating-point model",
                      fixed is not None and floating is not None and fixed - floating <= 0.3,
                      "no crossing of 2e-2 within the sweep" if fixed is None or floating is None else
                      f"{fixed:.2f} dB, floating-point model {floating:.2f} dB, gap {fixed - floating:+.2f} dB "
                      f"(0.3 dB allowed)")
        for name in runs:
            if curves[(mod, name)].required() is None and not name.endswith("pilots"):
                print(f"note {mod} {name}: no crossing of 2e-2 between {args.low:+.2f} and {args.high:+.2f} dB")
    if without:
        checker.check("example channel", False, f"run without {','.join(without)}, so no measurement of the target")
    if (args.spc, args.nfft) != (64, 256):
        checker.check("size", False, f"P={args.spc}, N={args.nfft}, but the target is judged at P=64, N=256")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
