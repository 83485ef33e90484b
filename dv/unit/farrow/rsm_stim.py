#!/usr/bin/env python3
"""Stimulus of the farrow test, with its expected outputs from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

FRAC_W = 15
# idle clocks after the last beat, so the resampler and gearbox empty
TAIL = 24


def step_max(spc):
    return min(32767, (1 << 21) // (2 * spc + 2))


def floor_shift(value, shift):
    return value >> shift


def positions(spc, mu, step):
    """q_j, validity and count K for one word."""
    lanes = 2 * spc
    q = [mu + floor_shift(j * step, 6) for j in range(lanes + 1)]
    valid = [j * (1 << FRAC_W) + q[j] < lanes * (1 << FRAC_W) for j in range(lanes + 1)]
    count = sum(valid)
    assert all(valid[:count]) and not any(valid[count:])
    return q, valid, count


def simulate(spc, clocks, work):
    """Registered outputs of every clock (valid, samples, suspect, overflow) from the C++ model."""
    lanes = 2 * spc
    lines = []
    for item in clocks:
        mu, step = item["word"] if item["word"] else (0, 0)
        samples = item["samples"] or [(0, 0, 0, 0)] * lanes
        parts = [f"{s[0]} {s[1]}" for s in samples] + [f"{s[2]} {s[3]}" for s in samples]
        lines.append(f"{item['restart']} {item['valid']} {item['suspect']} {int(item['word'] is not None)} {mu} {step} "
                     + " ".join(parts))
    outputs = []
    for row in refmodel.run("rsm", spc, 0, lines, ["restart"], work):
        values = [int(v) for v in row]
        valid, suspect, drop = values[:3]
        samples = None
        if valid:
            smp = values[3:]
            if len(smp) != 8 * spc:
                raise SystemExit(f"FAIL farrow: model beat of {len(smp)} values")
            samples = [(smp[2 * lane], smp[2 * lane + 1], smp[2 * (lanes + lane)], smp[2 * (lanes + lane) + 1])
                       for lane in range(lanes)]
        outputs.append((valid, samples, suspect, drop))
    return outputs


def build_stimulus(spc, rng, lead, beats):
    lanes = 2 * spc
    smax = step_max(spc)
    sample_clocks = []
    clock = 20 + max(0, lead)
    for index in range(beats):
        sample_clocks.append(clock)
        gap = rng.random() >= 0.85 and not 1200 <= index < 1400
        clock += int(rng.integers(2, 5)) if gap else 1
    total = clock + 40
    clocks = [dict(restart=0, valid=0, suspect=0, samples=None, word=None) for _ in range(total)]
    # smooth signal plus full-scale bursts
    time = np.arange(beats * lanes)
    base = 300 * np.sin(2 * np.pi * 0.037 * time) + 150 * np.cos(2 * np.pi * 0.11 * time + 1.0)
    noise = rng.integers(-512, 512, size=(4, beats * lanes))
    comps = []
    for c in range(4):
        wave = np.round(base * (1 if c % 2 == 0 else -0.7) + 40 * c).astype(int)
        burst = rng.random(beats * lanes) < 0.1
        comps.append(np.clip(np.where(burst, noise[c], wave), -512, 511))
    mu = 0
    step = 0
    for index, at in enumerate(sample_clocks):
        samples = [tuple(int(comps[c][index * lanes + lane]) for c in range(4)) for lane in range(lanes)]
        clocks[at].update(valid=1, suspect=int(rng.random() < 0.03), samples=samples)
        # a drifting NCO mixed with random words
        if rng.random() < 0.15:
            step = int(rng.choice([smax, -smax, 0, int(rng.integers(-smax, smax + 1))]))
        if rng.random() < 0.05:
            mu = int(rng.integers(0, 1 << FRAC_W))
        # a slow ADC for a while, so the gearbox overflows
        if 1200 <= index < 1400:
            step = -smax
        clocks[at - lead]["word"] = (mu, step)
        _, _, count = positions(spc, mu, step)
        mu = mu + floor_shift(count * step, 6) + (count - lanes) * (1 << FRAC_W)
        assert 0 <= mu <= (1 << FRAC_W) + (smax >> 6)
    clocks[sample_clocks[beats // 2]]["restart"] = 1
    clocks[sample_clocks[3 * beats // 4] + 1]["restart"] = 1
    return clocks


def pack_samples(spc, samples):
    """m/s_smp_data layout: index pol*2P + lane, word {Q, I}."""
    lanes = 2 * spc
    word = 0
    for lane, (xi, xq, yi, yq) in enumerate(samples):
        for pol, (i_part, q_part) in enumerate(((xi, xq), (yi, yq))):
            cpx = (i_part & 0x3FF) | ((q_part & 0x3FF) << 10)
            word |= cpx << (20 * (pol * lanes + lane))
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lead", type=int, default=0)
    parser.add_argument("--beats", type=int, default=2000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    clocks = build_stimulus(args.spc, rng, args.lead, args.beats)
    clocks += [dict(restart=0, valid=0, suspect=0, samples=None, word=None) for _ in range(TAIL)]
    os.makedirs(args.out, exist_ok=True)
    outputs = simulate(args.spc, clocks, args.out)
    lanes = 2 * args.spc
    data_w = 2 * lanes * 20
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for item in clocks:
            data = pack_samples(args.spc, item["samples"]) if item["samples"] else 0
            mu, step = item["word"] if item["word"] else (0, 0)
            ctl = item["restart"] | (item["valid"] << 1) | (item["suspect"] << 2) | ((item["word"] is not None) << 3)
            word = data | ((mu | ((step & 0xFFFF) << 16) | (ctl << 32)) << data_w)
            handle.write(f"{word:x}\n")
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for valid, samples, suspect, drop in outputs:
            data = pack_samples(args.spc, samples) if valid else 0
            word = data | ((valid | (suspect << 1) | (drop << 2)) << data_w)
            handle.write(f"{word:x}\n")
    with open(os.path.join(args.out, "stim.cfg"), "w") as handle:
        handle.write(f"{len(outputs)}\n")
    beats_out = sum(o[0] for o in outputs)
    print(f"reference model: {len(outputs)} clocks, {args.beats} input beats, {beats_out} output beats, "
          f"{sum(o[3] for o in outputs)} dropped pairs, lead {args.lead}")


if __name__ == "__main__":
    main()
