#!/usr/bin/env python3
"""Gearbox stimulus, with its expected outputs from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402


def build_stimulus(spc, rng):
    """Per clock: (flush, valid, count, parity, 2P+1 tags)."""
    out_n = 2 * spc
    clocks = []
    seq = [0]

    def beat(valid, count, parity, suspect=0, flush=0, reset=0):
        tags = []
        for lane in range(out_n + 1):
            if valid and lane < count:
                tags.append((suspect << 40) | (seq[0] + lane))
            else:
                tags.append(int(rng.integers(0, 1 << 41)))
        if valid:
            seq[0] += count
        clocks.append((flush | (reset << 1), valid, count, parity, tags))

    # random production counts with idle beats, a reset in mid-traffic
    for index in range(3000):
        if index == 1500:
            beat(1, out_n + 1, 1, reset=1)
            continue
        if rng.random() < 0.1:
            beat(0, int(rng.integers(0, out_n + 2)), int(rng.integers(0, 2)))
        else:
            count = int(rng.choice([out_n - 1, out_n, out_n + 1], p=[0.45, 0.2, 0.35]))
            beat(1, count, int(rng.integers(0, 2)), int(rng.random() < 0.05))

    # restart, then an ADC 1,000 ppm fast
    beat(0, 0, 0, flush=1)
    ppm_start = len(clocks)
    phase = 0.0
    for _ in range(6000):
        phase += out_n * 1e-3
        if phase >= 1.0:
            phase -= 1.0
            beat(1, out_n - 1, 1)
        else:
            beat(1, out_n, 1)

    ppm_end = len(clocks)

    # slow ADC out of range: sustained 2P+1 overflows
    for _ in range(400):
        beat(1, out_n + 1, 0)
    for _ in range(200):
        beat(1, out_n - 1, 0)

    # restart in mid-traffic with an off-time first sample
    beat(1, out_n, 0, flush=1)
    for _ in range(1500):
        count = int(rng.integers(out_n - 1, out_n + 2))
        beat(int(rng.random() < 0.9), count, 1)
    return clocks, (ppm_start, ppm_end)


def run_model(spc, clocks, work):
    """Per clock (m_valid, m_data tags, overflow) as seen after the edge, from the C++ model."""
    lines = []
    for flush, valid, count, parity, tags in clocks:
        items = [f"{tag & 0xFFFFF} {(tag >> 20) & 0xFFFFF} {tag >> 40}" for tag in tags[:count]]
        # a reset clears the gearbox as acq_restart does
        lines.append(f"{int(flush != 0)} {valid} {parity} {count} " + " ".join(items))
    # the model presents a clock's result in the next clock
    rows = refmodel.run("gearbox", spc, 0, lines + ["0 0 0 0"], [], work)[1:]
    result = []
    for row in rows:
        values = [int(v) for v in row]
        data = None
        if values[0]:
            data = [values[2 + 3 * lane] | (values[3 + 3 * lane] << 20) | (values[4 + 3 * lane] << 40)
                    for lane in range(2 * spc)]
        result.append((values[0], data, values[1]))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    clocks, (ppm_start, ppm_end) = build_stimulus(args.spc, rng)
    os.makedirs(args.out, exist_ok=True)
    result = run_model(args.spc, clocks, args.out)
    out_n = 2 * args.spc
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for flush, valid, count, parity, tags in clocks:
            word = 0
            for lane, tag in enumerate(tags):
                word |= tag << (41 * lane)
            word |= (parity | (count << 1) | (valid << 6) | (flush << 7)) << (41 * (out_n + 1))
            handle.write(f"{word:x}\n")
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for emit, data, drop in result:
            word = 0
            if emit:
                for lane, tag in enumerate(data):
                    word |= tag << (41 * lane)
            word |= (emit | (drop << 1)) << (41 * out_n)
            handle.write(f"{word:x}\n")
    emits = sum(r[0] for r in result)
    drops = sum(r[2] for r in result)
    with open(os.path.join(args.out, "stim.cfg"), "w") as handle:
        handle.write(f"{len(clocks)}\n")
    # skip the first 4P clocks while the gearbox fills after the restart
    settled = range(ppm_start + 4 * args.spc, ppm_end)
    idle = sum(1 for index in settled if not result[index][0])
    print(f"reference model: clocks {len(clocks)} output beats {emits} dropped pairs {drops}, "
          f"+1,000 ppm phase: {idle} idle clocks in {len(settled)}")


if __name__ == "__main__":
    main()
