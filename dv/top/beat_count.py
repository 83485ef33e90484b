#!/usr/bin/env python3
"""Compare the LLR beats of a scoreboard run with the reference model's."""
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True, help="output of the simulation")
    parser.add_argument("--llr", required=True, help="LLR dump of the AXI4-Stream monitor")
    args = parser.parse_args()

    with open(args.log) as handle:
        text = handle.read()
    summary = re.search(r"^scoreboard: (\d+) clocks compared, valid beats matched:(.*)$", text, re.M)
    ending = re.search(r"^firmware errors (\d+), stream violations (\d+), scoreboard mismatches (\d+), "
                       r"clocks (\d+), LLR beats (\d+)$", text, re.M)
    if not summary or not ending:
        print(f"FAIL beat_count: no scoreboard summary or end-of-run line in {args.log}")
        return 1
    fields = summary.group(2).split()
    matched = {fields[k]: int(fields[k + 1]) for k in range(0, len(fields) - 1, 2)}
    with open(args.llr) as handle:
        dumped = sum(1 for line in handle if line.strip())
    monitor = int(ending.group(5))

    failures = []
    if "mismatching streams" in text or int(ending.group(3)):
        failures.append("the scoreboard found mismatches")
    for name in ("fe", "rsm", "llr"):
        if name not in matched:
            failures.append(f"no {name} count in the scoreboard summary")
    if failures:
        print("FAIL beat_count: " + "; ".join(failures))
        return 1

    # Without a mismatch every valid beat of the model was matched by one of
    # the design, so the matched count is the model's count.
    idle = 1000.0 * (1 - matched["rsm"] / matched["fe"]) if matched["fe"] else float("nan")
    print(f"beat_count: model {matched['llr']} LLR beats, monitor {monitor}, dump {dumped}; "
          f"resampler beats {matched['rsm']} for {matched['fe']} front-end beats ({idle:.2f} per thousand idle)")
    if not monitor == dumped == matched["llr"]:
        failures.append("the monitor's LLR beat count differs from the model's")
    if matched["rsm"] >= matched["fe"]:
        failures.append("the gearbox never idled, so the vector is not fast")
    if failures:
        print("FAIL beat_count: " + "; ".join(failures))
        return 1
    print("PASS beat_count")
    return 0


if __name__ == "__main__":
    sys.exit(main())
