#!/usr/bin/env python3
"""Lock, scoreboard and payload erasure of a run of dv/fw/steady.c."""
import argparse
import json
import os
import re
import sys

import numpy as np

from acq_check import SF_LEN, read_dump, read_truth
from run_log import COMPARED, SUMMARY, Report

KIND_PAYLOAD = 0
LOCKED_NOTE = re.compile(r"^fw: LOCKED seen at clock (\d+), LLR beat (\d+), STATUS ([0-9a-f]+), INT_STATUS ([0-9a-f]+)$")
END_NOTE = re.compile(r"^fw: end of vector: clock (\d+), STATUS ([0-9a-f]+) \((\w+)\), INT_STATUS ([0-9a-f]+), "
                      r"LOCKED from clock (\d+), (\d+) reads in LOCKED, (\d+) reads out of LOCKED, "
                      r"LOCK_GAINED (set|clear) at LOCKED, (\d+) lock events after it, (\d+) LLR beats$")
STATE_NOTE = re.compile(r"^fw: clock (\d+), ADC beat (\d+), LLR beat (\d+): (\w+)$")


def read_log(path):
    notes = {"states": [], "locked": None, "end": None, "summary": None, "compared": None,
             "model": False, "mismatch": []}
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if match := STATE_NOTE.match(line):
                notes["states"].append((int(match[1]), match[4]))
            elif match := LOCKED_NOTE.match(line):
                notes["locked"] = (int(match[1]), int(match[2]), int(match[3], 16), int(match[4], 16))
            elif match := END_NOTE.match(line):
                notes["end"] = match
            elif match := SUMMARY.match(line):
                notes["summary"] = [int(v) for v in match.groups()]
            elif match := COMPARED.match(line):
                notes["compared"] = int(match[1])
            elif line.startswith("scoreboard: model "):
                notes["model"] = True
            elif line.startswith("MISMATCH"):
                notes["mismatch"].append(line)
    return notes


def lock_result(notes):
    if notes["locked"] is None:
        return False, "LOCKED never seen in STATUS"
    if notes["end"] is None:
        return False, "the firmware left no end-of-vector note, so the run did not finish"
    end = notes["end"]
    clock = notes["locked"][0]
    left = [f"{name} at clock {at}" for at, name in notes["states"] if at > clock and name != "LOCKED"]
    problems = []
    if end[8] != "set":
        problems.append("INT_STATUS.LOCK_GAINED clear at the first LOCKED")
    if int(end[7]):
        problems.append(f"{end[7]} STATUS reads out of LOCKED ({', '.join(left[:4]) or 'between polls'})")
    if int(end[9]):
        problems.append(f"LOCK_LOST or LOCK_GAINED set {end[9]} times after LOCKED")
    if end[3] != "LOCKED":
        problems.append(f"{end[3]} at the end")
    detail = (f"LOCKED from clock {clock}, {end[6]} STATUS reads in LOCKED to clock {end[1]}, "
              f"INT_STATUS {end[4]} at the end")
    return not problems, "; ".join(problems + [detail]) if problems else detail


def scoreboard_result(notes):
    summary = notes["summary"]
    if not notes["model"]:
        return False, "the scoreboard's model was not loaded"
    if summary is None or notes["compared"] is None:
        return False, "the run left no scoreboard summary"
    if notes["mismatch"] or summary[2]:
        first = notes["mismatch"][0] if notes["mismatch"] else "no MISMATCH line"
        return False, f"{summary[2]} mismatches, first: {first}"
    return True, f"the design equals the model over {notes['compared']} clocks"


def erased_stretches(erased, first):
    """Runs of beats with an erased payload symbol, as (first beat, beats)."""
    beats = np.flatnonzero(erased.any(axis=(1, 2))) + first
    runs = []
    for beat in beats:
        if runs and beat <= runs[-1][0] + runs[-1][1]:
            runs[-1][1] = beat - runs[-1][0] + 1
        else:
            runs.append([int(beat), 1])
    return runs


def erasure_result(args, notes):
    if notes["locked"] is None:
        return False, "LOCKED never seen, so there is no stretch to check"
    with open(os.path.join(args.vec, "header.json")) as handle:
        slot_bits = 2 * json.load(handle)["bits_per_dim"]
    position, kind, _, _ = read_truth(os.path.join(args.vec, "truth.txt"), slot_bits)
    kind_at = np.full(SF_LEN, -1)
    known = position >= 0
    kind_at[position[known]] = kind[known]
    if (kind_at < 0).any():
        return False, "the vector's truth does not cover a whole superframe"

    start, erased, _ = read_dump(args.llr, args.spc)
    first = notes["locked"][1] + int(round(args.after * SF_LEN / args.spc))
    if first >= len(start):
        return False, f"the dump ends at LLR beat {len(start)}, before the stretch from beat {first}"

    # superframe position of every symbol from its beat's distance to the last frame start
    starts = np.flatnonzero(start)
    beats = np.arange(first, len(start))
    last = np.searchsorted(starts, beats, side="right") - 1
    if (last < 0).any():
        return False, f"no frame start before LLR beat {first}"
    pos = (beats - starts[last])[:, None] * args.spc + np.arange(args.spc)[None, :]
    outside = int((pos >= SF_LEN).sum())
    if outside:
        return False, f"{outside} symbol positions lie beyond a superframe after their frame start"

    payload = kind_at[pos] == KIND_PAYLOAD
    window = erased[first:]
    shares = []
    for pol in (0, 1):
        total = int(payload.sum())
        lost = int((window[:, pol, :] & payload).sum())
        shares.append((lost, total))
    lost = sum(s[0] for s in shares)
    total = sum(s[1] for s in shares)
    share = lost / total if total else float("nan")
    print(f"steady_check: LLR beats {first} to {len(start) - 1} ({args.after} superframes after the LOCKED read "
          f"at LLR beat {notes['locked'][1]}), payload symbols erased: "
          f"X {shares[0][0]} of {shares[0][1]} ({100 * shares[0][0] / shares[0][1]:.3f} %), "
          f"Y {shares[1][0]} of {shares[1][1]} ({100 * shares[1][0] / shares[1][1]:.3f} %), "
          f"both {lost} of {total} ({100 * share:.3f} %)")
    runs = erased_stretches(window & payload[:, None, :], first)
    if runs:
        print("steady_check: stretches with erased payload (first LLR beat + beats): " +
              ", ".join(f"{beat}+{length}" for beat, length in runs[:12]) + (" ..." if len(runs) > 12 else ""))
    passed = total > 0 and share <= args.limit
    return passed, f"{lost} of {total} payload symbols erased ({100 * share:.3f} %), limit {100 * args.limit:.1f} %"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True, help="simulation log of a run with dv/fw/steady.c")
    parser.add_argument("--llr", required=True, help="LLR dump of the run")
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--after", type=float, default=2.25, help="superframes from the LOCKED read to the stretch")
    parser.add_argument("--limit", type=float, default=3e-3, help="largest share of erased payload symbols")
    parser.add_argument("--case", default="steady_check", help="prefix of the check names")
    args = parser.parse_args()

    report = Report(args.case)
    try:
        notes = read_log(args.log)
    except OSError as error:
        print(f"FAIL {args.case}.input: {error}")
        return 1
    report.check("lock", *lock_result(notes))
    report.check("scoreboard", *scoreboard_result(notes))
    try:
        passed, detail = erasure_result(args, notes)
    except (OSError, SystemExit, ValueError) as error:
        passed, detail = False, f"the dump or vector could not be read: {error}"
    report.check("erasure", passed, detail)
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
