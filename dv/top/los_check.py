#!/usr/bin/env python3
"""Lock budget from LOS clearing, scoreboard and LLR checks of a run of dv/fw/los_first.c."""
import argparse
import json
import math
import os
import re
import subprocess
import sys

from run_log import COMPARED, SUMMARY, Report

STATE = re.compile(r"^fw: clock (\d+), ADC beat (\d+): (\w+)$")
LOS_SET = re.compile(r"^fw: clock (\d+), ADC beat (\d+): STATUS\.LOS set$")
LOS_CLEAR = re.compile(r"^fw: clock (\d+), ADC beat (\d+): STATUS\.LOS clear, (\d+) clocks after the read before$")
LOS_EVENT = re.compile(r"^fw: clock \d+: INT_STATUS ([0-9a-f]+) after LOS cleared")
LOCKED = re.compile(r"^fw: clock (\d+): LOCKED (\d+) clocks .* (\d+) clocks after the read before$")
FALLBACK = re.compile(r"^fw: clock (\d+): back in SIGNAL with cause (\w+)")
GAP = re.compile(r"^fw: STATUS reads at most (\d+) clocks apart$")
END = re.compile(r"^fw: end at clock (\d+) \(([^)]*)\): STATUS [0-9a-f]+ \((\w+)\), cause \w+, "
                 r"RETRY_CNT summed (\d+)")
# The scoreboard starts at R3, after the testbench's reset of 8 clocks.
SCOREBOARD_LAG = 16
INT_LOS = 1


def read_log(path):
    run = {"states": [], "los_set": [], "los_clear": [], "fallbacks": [], "mismatch": 0}
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if match := LOS_SET.match(line):
                run["los_set"].append((int(match[1]), int(match[2])))
            elif match := LOS_CLEAR.match(line):
                run["los_clear"].append((int(match[1]), int(match[2]), int(match[3])))
            elif match := STATE.match(line):
                run["states"].append((int(match[1]), int(match[2]), match[3]))
            elif match := LOS_EVENT.match(line):
                run["events"] = int(match[1], 16)
            elif match := LOCKED.match(line):
                run["locked"] = (int(match[1]), int(match[2]), int(match[3]))
            elif match := FALLBACK.match(line):
                run["fallbacks"].append((int(match[1]), match[2]))
            elif match := GAP.match(line):
                run["gap"] = int(match[1])
            elif match := END.match(line):
                run["end"] = (int(match[1]), match[2], match[3], int(match[4]))
            elif match := SUMMARY.match(line):
                run["summary"] = tuple(int(v) for v in match.groups())
            elif match := COMPARED.match(line):
                run["compared"] = int(match[1])
            elif line.startswith("MISMATCH"):
                run["mismatch"] += 1
    return run


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True, help="simulation log of a run with dv/fw/los_first.c")
    parser.add_argument("--case", required=True, help="prefix of the check names")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--window", type=int, required=True, help="clocks the firmware runs after LOCKED")
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--llr", required=True, help="LLR dump of the run")
    parser.add_argument("--float-llr", required=True, help="LLR dump of the floating-point model on the vector")
    args = parser.parse_args()
    budget = (1 << 19) // args.spc
    report = Report(args.case)

    run = read_log(args.log) if os.path.exists(args.log) else None
    if run is None or "end" not in run:
        reason = "no log" if run is None else "the firmware did not reach its end"
        for name in ("los", "first_attempt", "lock_budget", "scoreboard", "llr_window"):
            report.check(name, False, f"{reason}, so the check cannot decide")
        return 1

    # the design's course, for the log
    for clock, beat, state in run["states"]:
        print(f"los_check: clock {clock}, ADC beat {beat}: {state}")
    for clock, cause in run["fallbacks"]:
        print(f"los_check: clock {clock}: back in SIGNAL, cause {cause}")
    end_clock, end_reason, end_state, retries = run["end"]
    gap = run.get("gap", 0)
    print(f"los_check: run ended at clock {end_clock} ({end_reason}) in {end_state}, RETRY_CNT summed {retries}, "
          f"STATUS reads at most {gap} clocks apart")

    # The FE shows LOS from reset until it has measured the signal, so the
    # check wants the vector's own loss: LOS set within its beats and clear after.
    with open(os.path.join(args.vec, "header.json")) as handle:
        params = json.load(handle)["params"]
    # ADC sample k is taken at (timing + k / ratio) / 2 symbols (chan.py)
    ratio = 1.0 + params["ppm"] * 1e-6
    first_sample = [math.ceil((2 * start - params["timing"]) * ratio) for start, _ in params["los"]]
    end_sample = [math.ceil((2 * (start + length) - params["timing"]) * ratio) for start, length in params["los"]]
    losses = [(first // (2 * args.spc), (end - 1) // (2 * args.spc)) for first, end in zip(first_sample, end_sample)]
    events = run.get("events")
    event_seen = events is not None and bool(events & INT_LOS)
    clear = run["los_clear"][-1] if run["los_clear"] else None
    for first, last in losses:
        sets = [(clock, beat) for clock, beat in run["los_set"] if first <= beat <= last + 64]
        cleared = clear is not None and sets and clear[0] > sets[0][0]
        report.check("los", bool(sets) and cleared,
                     f"light lost for ADC beats {first} to {last}, STATUS.LOS set at "
                     f"{f'clock {sets[0][0]}, ADC beat {sets[0][1]}' if sets else 'no read in them'}, "
                     f"INT_STATUS.LOS {'set' if event_seen else 'not set'} when it cleared, last clear at "
                     f"{f'clock {clear[0]}, ADC beat {clear[1]}' if clear else 'no read'}")
    if not losses:
        report.check("los", False, "the vector has no loss of signal")

    # the loss must end the first attempt, or the case no longer tests what it was made for
    first = run["fallbacks"][0] if run["fallbacks"] else None
    before = [state for clock, _, state in run["states"] if first and clock < first[0]]
    began = first is not None and len(before) > 1
    report.check("first_attempt", began and first[1] == "los",
                 f"first fall-back to SIGNAL at clock {first[0]} from {before[-1]}, cause {first[1]}" if began
                 else "no fall-back to SIGNAL seen after the first attempt began")

    # LOCKED within the budget, in clocks of the STATUS reads
    locked = run.get("locked")
    if clear is None:
        report.check("lock_budget", False, "LOS never cleared, so the budget has no start")
    elif locked is None:
        ran = end_clock - clear[0]
        ok_to_judge = ran > budget
        report.check("lock_budget", False,
                     f"no LOCKED in the {ran} clocks after LOS cleared at clock {clear[0]} (read {clear[2]} clocks "
                     f"after the read before), budget {budget}"
                     + ("" if ok_to_judge else ", and the run ended before the budget did"))
    else:
        report.check("lock_budget", locked[1] <= budget,
                     f"LOCKED at clock {locked[0]}, {locked[1]} clocks ({locked[1] * args.spc} symbols) after "
                     f"LOS cleared at clock {clear[0]}, budget {budget} clocks; the two reads came "
                     f"{clear[2]} and {locked[2]} clocks after the reads before them")

    # scoreboard over the whole run
    summary = run.get("summary")
    compared = run.get("compared")
    if summary is None or compared is None:
        report.check("scoreboard", False, "no scoreboard summary in the log (model not loaded or run not ended)")
    else:
        fw_errors, violations, mismatches, clocks = summary
        whole = compared + SCOREBOARD_LAG >= clocks
        report.check("scoreboard", mismatches == 0 and not run["mismatch"] and whole,
                     f"{compared} of {clocks} clocks compared, {mismatches} mismatches")
        report.check("firmware", fw_errors == 0 and violations == 0,
                     f"{fw_errors} firmware errors, {violations} stream violations")

    # LLRs of the window after LOCKED, and any released before it
    windowed = locked is not None and end_reason == "LLR window after LOCKED" and end_clock - locked[0] >= args.window
    report.check("llr_window", windowed,
                 f"{end_clock - locked[0]} clocks after LOCKED, {args.window} wanted" if locked
                 else "no LOCKED, so no LLRs after it to check")
    command = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "acq_check.py"),
               "--vec", args.vec, "--llr", args.llr, "--float-llr", args.float_llr, "--spc", str(args.spc),
               "--both-pols", "--case", args.case]
    if not windowed:
        command.append("--lock-optional")
    sys.stdout.flush()
    llr_code = subprocess.run(command).returncode

    if report.failed or llr_code:
        print(f"los_check: {args.case} failed {' '.join(report.failed)}{' and the LLR check' if llr_code else ''}")
        return 1
    print(f"PASS {args.case}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
