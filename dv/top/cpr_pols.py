#!/usr/bin/env python3
"""Find which transmitted polarization each CPR output of a model run carries."""
import argparse
import sys

import numpy as np


def read_cpr(path, spc):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 3 + 4 * spc:
                raise SystemExit(f"FAIL {path}:{number} unparsed line")
            rows.append([float(v) for v in fields[3:]])
    words = np.array(rows).reshape(len(rows), 2 * spc, 2)
    return [(words[:, p * spc:(p + 1) * spc, 0] + 1j * words[:, p * spc:(p + 1) * spc, 1]).reshape(-1)
            for p in (0, 1)]


def read_sent(path):
    levels = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            levels.append([int(v) for v in line.split()[3:7]])
    levels = np.array(levels)
    return [levels[:, 0] + 1j * levels[:, 1], levels[:, 2] + 1j * levels[:, 3]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cpr", required=True, help="cpr.txt of a floating-point model run")
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--expect", required=True,
                        help="what outputs 0 and 1 must carry, for example Y,X* (* for conjugated)")
    parser.add_argument("--symbols", type=int, default=2048, help="last symbols of each output to use")
    args = parser.parse_args()

    outputs = read_cpr(args.cpr, args.spc)
    sent = read_sent(args.vec + "/truth.txt")
    # The correlation magnitude ignores a constant phase, so a quadrant
    # left by the CPR does not matter. A short stretch keeps slips out.
    found = []
    for p, output in enumerate(outputs):
        stretch = output[-args.symbols:]
        if len(stretch) < args.symbols:
            print(f"FAIL CPR output {p} has only {len(stretch)} symbols")
            return 1
        scores = {}
        for q in (0, 1):
            for conj in (False, True):
                reference = np.conj(sent[q]) if conj else sent[q]
                size = len(reference) + len(stretch)
                corr = np.fft.ifft(np.fft.fft(reference, size) * np.conj(np.fft.fft(stretch, size)))
                scale = np.linalg.norm(stretch) * np.sqrt(np.mean(np.abs(reference) ** 2) * len(stretch))
                scores["XY"[q] + ("*" if conj else "")] = float(np.abs(corr).max() / scale)
        best = max(scores, key=scores.get)
        found.append(best)
        print("cpr_pols: output %d carries %s (%s)" % (
            p, best, ", ".join(f"{name} {value:.2f}" for name, value in scores.items())))
    expected = args.expect.split(",")
    if found != expected:
        print(f"FAIL CPR outputs carry {','.join(found)}, the case needs {args.expect}")
        return 1
    print("PASS cpr_pols")
    return 0


if __name__ == "__main__":
    sys.exit(main())
