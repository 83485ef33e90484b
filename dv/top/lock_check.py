#!/usr/bin/env python3
"""Sequencer states of a top-level run, from the chain firmware's notes in its log."""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "model"))
from common import Checker  # noqa: E402

LOCKED = "LOCKED"
STATE = re.compile(r"^fw: clock (\d+), ADC beat (\d+): (\w+)$")
RESTART = re.compile(r"^fw: clock (\d+): ACQ_START after")
END = re.compile(r"^fw: end of vector: STATUS [0-9a-f]+ \((\w+)\)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True, help="simulation log of a run with dv/fw/chain.c")
    parser.add_argument("--lock-by", type=int, default=None, help="ADC beat by which LOCKED must be reached")
    parser.add_argument("--stay-locked", action="store_true",
                        help="LOCKED left only by the firmware's own ACQ_START")
    parser.add_argument("--locks-min", type=int, default=1, help="entries to LOCKED wanted")
    args = parser.parse_args()

    events, final = [], None
    with open(args.log) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if match := STATE.match(line):
                events.append(("state", int(match[1]), int(match[2]), match[3]))
            elif match := RESTART.match(line):
                events.append(("restart", int(match[1]), None, None))
            elif match := END.match(line):
                final = match[1]
    if final is None:
        print(f"FAIL lock_input: {args.log} has no end-of-vector note, so the run did not finish")
        return 1

    first_beat, locks, exits, state = None, 0, [], None
    for kind, clock, beat, name in events:
        if kind == "restart":
            state = None
            continue
        if name == LOCKED:
            locks += 1
            if first_beat is None:
                first_beat = beat
        elif state == LOCKED:
            exits.append(f"{name} at clock {clock}")
        state = name
    if final != LOCKED and state == LOCKED:
        exits.append(f"{final} at the end")
    print(f"lock_check: {locks} entries to LOCKED, first at ADC beat {first_beat}, "
          f"{len(exits)} exits other than restarts, {final} at the end")

    checker = Checker("lock_check")
    if args.lock_by is not None:
        checker.check("lock_budget", first_beat is not None and first_beat <= args.lock_by,
                      f"LOCKED first at ADC beat {first_beat}, required by beat {args.lock_by}")
    checker.check("lock_count", locks >= args.locks_min, f"LOCKED reached {locks} times, at least {args.locks_min} wanted")
    if args.stay_locked:
        exits_text = ", ".join(exits[:4]) + (" ..." if len(exits) > 4 else "")
        checker.check("lock_kept", not exits, f"LOCKED left for {exits_text or 'nothing'}")
    return checker.finish()

if __name__ == "__main__":
    sys.exit(main())
