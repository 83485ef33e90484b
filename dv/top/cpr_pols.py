#!/usr/bin/env python3
"""Find which transmitted polarization each CPR output of a model or design run carries."""
import argparse
import sys

import numpy as np


def signed10(value):
    return value - 1024 if value & 512 else value


def read_cpr(path, spc, symbols):
    """CPR output beats of a floating-point model run (clock, valid, suspect, 4P numbers) or of the
    design's dump (clock, state, suspect, one hex bus of 2P words). Of a design dump only the last
    stretch of consecutive clocks that holds enough symbols is kept, so that a fall-back from FRAME does
    not mix two acquisitions."""
    rows, clocks = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) == 3 + 4 * spc:
                rows.append([float(v) for v in fields[3:]])
            elif len(fields) == 4 and len(fields[3]) == 10 * spc:
                bus = int(fields[3], 16)
                words = [(bus >> (20 * w)) & 0xFFFFF for w in range(2 * spc)]
                rows.append([v for word in words for v in (signed10(word & 1023), signed10(word >> 10))])
            else:
                raise SystemExit(f"FAIL {path}:{number} unparsed line")
            clocks.append(int(fields[0]))
    if not rows:
        raise SystemExit(f"FAIL {path} holds no CPR beat")
    starts = [0] + [i for i in range(1, len(clocks)) if clocks[i] - clocks[i - 1] > 64]
    ends = starts[1:] + [len(clocks)]
    long_enough = [begin for begin, end in zip(starts, ends) if (end - begin) * spc >= symbols]
    start = long_enough[-1] if long_enough else starts[-1]
    end = ends[starts.index(start)]
    rows = rows[:end]
    words = np.array(rows[start:]).reshape(len(rows) - start, 2 * spc, 2)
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
    parser.add_argument("--cpr", required=True,
                        help="cpr.txt of a floating-point model run, or the design's dump (+cpr_dump)")
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--expect", required=True,
                        help="what outputs 0 and 1 must carry, for example Y,X* (* for conjugated), or same or "
                        "apart for one transmitted polarization on both or a different one on each")
    parser.add_argument("--symbols", type=int, default=2048, help="last symbols of each output to use")
    parser.add_argument("--min-score", type=float, default=0.5,
                        help="smallest correlation that counts as carrying a polarization, with same or apart")
    args = parser.parse_args()

    outputs = read_cpr(args.cpr, args.spc, args.symbols)
    sent = read_sent(args.vec + "/truth.txt")
    # The correlation magnitude ignores a constant phase, so a quadrant
    # left by the CPR does not matter. A short stretch keeps slips out.
    found = []
    for p, output in enumerate(outputs):
        stretch = output[-args.symbols:]
        if len(stretch) < args.symbols:
            print(f"FAIL cpr_pols.output_{p}_length: CPR output {p} has only {len(stretch)} symbols")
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
        weak = args.expect in ("same", "apart") and scores[best] < args.min_score
        print("cpr_pols: output %d carries %s (%s)" % (
            p, best, ", ".join(f"{name} {value:.2f}" for name, value in scores.items())))
        if weak:
            print(f"FAIL cpr_pols.output_{p}_score: CPR output {p} correlates with no transmitted polarization above {args.min_score}")
            return 1
    if args.expect in ("same", "apart"):
        same = found[0][0] == found[1][0]
        if same != (args.expect == "same"):
            print(f"FAIL cpr_pols.polarizations: CPR outputs carry {','.join(found)}, the case needs the polarizations {args.expect}")
            return 1
        print("PASS cpr_pols")
        return 0
    expected = args.expect.split(",")
    if found != expected:
        print(f"FAIL cpr_pols.polarizations: CPR outputs carry {','.join(found)}, the case needs {args.expect}")
        return 1
    print("PASS cpr_pols")
    return 0


if __name__ == "__main__":
    sys.exit(main())
