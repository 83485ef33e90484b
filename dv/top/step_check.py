#!/usr/bin/env python3
"""The timing step in LOCKED against the channel's clock offset, from the scoreboard's timing dump."""
import argparse
import json
import os
import sys

import numpy as np

LOCKED = 9
# The step held in LOCKED must stay where the ted test requires the loop to
# pull in, within 10 % of the right value, in every block of 600 words.
BLOCK = 600
TOLERANCE = 0.10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tim", required=True, help="timing dump of the run (+tim_dump)")
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    args = parser.parse_args()

    with open(os.path.join(args.vec, "header.json")) as handle:
        ppm = json.load(handle)["params"]["ppm"]
    right = ppm * 2 ** 21 * 1e-6
    rows = []
    with open(args.tim) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 4:
                print(f"FAIL step_input: {args.tim}:{number} unparsed line")
                return 1
            rows.append([int(v) for v in fields])
    words = np.array(rows, dtype=np.int64).reshape(-1, 4)
    steps = words[words[:, 1] == LOCKED, 2]
    blocks = len(steps) // BLOCK
    if blocks < 2:
        print(f"FAIL step_input: {len(steps)} timing words in LOCKED, at least {2 * BLOCK} needed")
        return 1

    means = steps[:blocks * BLOCK].reshape(blocks, BLOCK).mean(axis=1)
    short = steps[:len(steps) // 64 * 64].reshape(-1, 64).mean(axis=1)
    worst = means[np.argmax(np.abs(means - right))]
    print(f"step_check: {len(steps)} words in LOCKED, right step {right:.1f}; means of {BLOCK} words from "
          f"{means.min():.1f} to {means.max():.1f}, of 64 words from {short.min():.1f} to {short.max():.1f} "
          f"(peak to peak {short.max() - short.min():.1f}), words from {steps.min()} to {steps.max()}")
    if abs(worst - right) > TOLERANCE * abs(right):
        print(f"FAIL step_held: a mean of {BLOCK} words in LOCKED is {worst:.1f}, "
              f"{abs(worst - right) / abs(right):.0%} off the right step {right:.1f} (limit {TOLERANCE:.0%})")
        return 1
    print("PASS step_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
