#!/usr/bin/env python3
"""Clock-stepped model of the resampler chapter, with stimulus for the farrow test."""
import argparse
import os

import numpy as np

SMP_W = 10
FRAC_W = 15
SIXTH = 10923
LATENCY_TO_GEARBOX = 18
POP_DELAY = 3


def step_max(spc):
    return min(32767, (1 << 21) // (2 * spc + 2))


def floor_shift(value, shift):
    return value >> shift


def rnd_sat(value, shift, width):
    rounded = (value + (1 << (shift - 1))) >> shift
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, rounded))


def farrow(xm1, x0, x1, x2, frac):
    d3 = -xm1 + 3 * x0 - 3 * x1 + x2
    d2 = 3 * xm1 - 6 * x0 + 3 * x1
    d1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2
    t2 = d2 + floor_shift(d3 * frac, FRAC_W)
    t1 = d1 + floor_shift(t2 * frac, FRAC_W)
    t0 = floor_shift(t1 * frac, FRAC_W)
    return rnd_sat(t0 * SIXTH + x0 * (1 << 16), 16, SMP_W)


def positions(spc, mu, step):
    """q_j, validity and count K for one word."""
    lanes = 2 * spc
    q = [mu + floor_shift(j * step, 6) for j in range(lanes + 1)]
    valid = [j * (1 << FRAC_W) + q[j] < lanes * (1 << FRAC_W) for j in range(lanes + 1)]
    count = sum(valid)
    assert all(valid[:count]) and not any(valid[count:])
    return q, valid, count


def interpolate_beat(spc, window, mu, step):
    """window: list of 2P+6 samples, each a tuple of four components."""
    q, valid, count = positions(spc, mu, step)
    out = []
    for j in range(count):
        base = j + 2 + (q[j] >> FRAC_W)
        frac = q[j] & ((1 << FRAC_W) - 1)
        taps = window[base - 1:base + 3]
        out.append(tuple(farrow(taps[0][c], taps[1][c], taps[2][c], taps[3][c], frac) for c in range(4)))
    return out, count


def simulate(spc, clocks):
    """clocks: list of dicts with restart, valid, suspect, samples, word (or None).
    Returns per clock the registered outputs (valid, samples, suspect, overflow)."""
    lanes = 2 * spc
    cap = 4 * spc
    total = len(clocks)
    fifo = []
    history = None
    history_valid = False
    previous_suspect = False
    parity = 0
    # gearbox input events by clock
    arrivals = {}
    outputs = [(0, None, 0, 0)] * (total + LATENCY_TO_GEARBOX + 2)

    # pairing and per-beat interpolation, in clock order
    pending_pops = {}
    for clock, item in enumerate(clocks):
        if item["valid"]:
            pending_pops[clock + POP_DELAY] = item
    for clock in range(total + POP_DELAY + 1):
        restart = clocks[clock]["restart"] if clock < total else 0
        beat = pending_pops.get(clock)
        if beat is not None:
            word = fifo.pop(0) if fifo else (0, 0)
            has_history = history_valid and not restart
            q, valid, count = positions(spc, *word)
            if has_history:
                window = history + beat["samples"]
                samples, count = interpolate_beat(spc, window, *word)
                suspect = int(beat["suspect"] or previous_suspect)
                arrivals[clock - POP_DELAY + LATENCY_TO_GEARBOX] = (samples, parity, suspect)
            parity ^= count & 1
            history = beat["samples"][-6:]
            history_valid = True
            previous_suspect = beat["suspect"]
        elif restart:
            history_valid = False
        if clock < total and clocks[clock]["word"] is not None:
            fifo.append(clocks[clock]["word"])
            assert len(fifo) <= 64

    held = []
    aligned = False
    for clock in range(total + LATENCY_TO_GEARBOX + 1):
        restart = clocks[clock]["restart"] if clock < total else 0
        if restart:
            held = []
            aligned = False
            outputs[clock + 1] = (0, None, 0, 0)
            continue
        if clock in arrivals:
            samples, beat_parity, suspect = arrivals[clock]
            items = [(s, suspect) for s in samples]
            if not aligned and beat_parity and items:
                items = items[1:]
            if samples:
                aligned = True
            held += items
        emit = len(held) >= lanes
        data = None
        if emit:
            data = held[:lanes]
            held = held[lanes:]
        drop = len(held) > cap
        if drop:
            held = held[:-2]
        if emit:
            outputs[clock + 1] = (1, [d[0] for d in data], int(any(d[1] for d in data)), int(drop))
        else:
            outputs[clock + 1] = (0, None, 0, int(drop))
    return outputs[:total + LATENCY_TO_GEARBOX + 2]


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
    outputs = simulate(args.spc, clocks)
    lanes = 2 * args.spc
    data_w = 2 * lanes * 20
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for item in clocks + [dict(restart=0, valid=0, suspect=0, samples=None, word=None)] * (len(outputs) - len(clocks)):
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
    print(f"model: {len(outputs)} clocks, {args.beats} input beats, {beats_out} output beats, "
          f"{sum(o[3] for o in outputs)} dropped pairs, lead {args.lead}")


if __name__ == "__main__":
    main()
