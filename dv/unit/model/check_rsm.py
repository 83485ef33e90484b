#!/usr/bin/env python3
"""RSM model against float Lagrange interpolation at the chapter's positions, and sample conservation."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

LANES = 2 * SPC
UNIT = 1 << 15
STEP_MAX = min(32767, (1 << 21) // (LANES + 2))
GEARBOX_OUT = 19


def lagrange(samples, pos):
    base = math.floor(pos)
    frac = pos - base
    xm1, x0, x1, x2 = (samples[base + k] for k in (-1, 0, 1, 2))
    return (-frac * (frac - 1) * (frac - 2) / 6 * xm1 + (frac + 1) * (frac - 1) * (frac - 2) / 2 * x0
            - (frac + 1) * frac * (frac - 2) / 2 * x1 + (frac + 1) * frac * (frac - 1) / 6 * x2)


def build(seed, beats, step_of, suspect_beats=(), idle=0.1):
    rng = np.random.default_rng(seed)
    comps = rng.integers(-300, 301, size=(4, beats * LANES))
    lines, arrivals = [], []
    words = []
    mu = 0
    b = 0
    clock = 0
    while b < beats:
        if rng.random() < idle:
            lines.append("0 0 0 0 0 " + " ".join(["0 0"] * 2 * LANES))
            clock += 1
            continue
        step = max(-STEP_MAX, min(STEP_MAX, step_of(b)))
        q = [mu + ((j * step) >> 6) for j in range(LANES + 1)]
        count = max(j + 1 for j in range(LANES + 1) if j * UNIT + q[j] < LANES * UNIT)
        words.append((mu, step, q, count))
        fields = [1, int(b in suspect_beats), 1, mu, step]
        for p in range(2):
            for lane in range(LANES):
                fields += [int(comps[2 * p, b * LANES + lane]), int(comps[2 * p + 1, b * LANES + lane])]
        lines.append(" ".join(str(v) for v in fields))
        arrivals.append(clock)
        # next word as the NCO moves it, q of candidate K by the same rule
        mu = mu + ((count * step) >> 6) - (LANES - count) * UNIT
        b += 1
        clock += 1
    lines += ["0 0 0 0 0 " + " ".join(["0 0"] * 2 * LANES)] * (GEARBOX_OUT + 4)
    return comps, lines, arrivals, words


def expected_stream(comps, words, suspect_beats):
    """Samples in gearbox order: (beat, position, suspect) after history fill and alignment."""
    parity = 0
    aligned = False
    stream = []
    per_beat = []
    for b, (mu, step, q, count) in enumerate(words):
        before = parity
        if count % 2:
            parity ^= 1
        if b == 0:
            per_beat.append([])
            continue
        flag = (b in suspect_beats) or (b - 1 in suspect_beats)
        items = [(b, LANES * b - 4 + (j * UNIT + q[j]) / UNIT, flag) for j in range(count)]
        if not aligned:
            if before == 1 and count > 0:
                items = items[1:]
            if items:
                aligned = True
        per_beat.append(items)
    return per_beat


def gearbox(per_beat, arrivals):
    # every clock, with or without an arriving beat, 2P held samples leave as one beat
    held, out, drops = [], [], []
    by_clock = dict(zip(arrivals, per_beat))
    for clock in range(arrivals[0], arrivals[-1] + 5):
        items = list(by_clock.get(clock, []))
        total = len(held) + len(items)
        leaving = LANES if total >= LANES else 0
        if total - leaving > 2 * LANES:
            items = items[:-2]
            drops.append(clock + GEARBOX_OUT)
        held += items
        if len(held) >= LANES:
            out.append((clock + GEARBOX_OUT, held[:LANES]))
            held = held[LANES:]
    return out, drops


def parse(rows):
    beats, overflows = [], []
    for clock, row in enumerate(rows):
        if row[2] == "1":
            overflows.append(clock)
        if row[0] == "1":
            values = np.array([float(v) for v in row[3:]])
            beats.append((clock, int(row[1]), values))
    return beats, overflows


def run_case(checker, name, seed, beats, step_of, suspect_beats=(), idle=0.1):
    comps, lines, arrivals, words = build(seed, beats, step_of, suspect_beats, idle)
    per_beat = expected_stream(comps, words, suspect_beats)
    want, drops = gearbox(per_beat, arrivals)
    got, overflows = parse(run_unit("rsm", 1, lines, f"rsm_{name}"))
    got_float, _ = parse(run_unit("rsm", 1, lines, f"rsm_{name}_float", use_float=True))
    counts = {c for *_, c in words}

    timing = [c for c, *_ in got] == [c for c, _ in want]
    checker.check(f"rsm {name} beats", timing and overflows == drops,
                  f"{len(got)} output beats (expected {len(want)}), {len(overflows)} overflows "
                  f"(expected {len(drops)}), K seen {sorted(counts)}")
    if not timing:
        return

    worst = worst_float = 0.0
    flag_errors = 0
    for (clock, flag, values), (_, vals_f), (_, items) in zip(got, [(g[0], g[2]) for g in got_float], want):
        if flag != int(any(f for _, _, f in items)):
            flag_errors += 1
        for lane, (_, pos, _) in enumerate(items):
            for comp in range(4):
                pol, part = divmod(comp, 2)
                ref = lagrange(comps[comp], pos)
                ref = max(-512, min(511, ref))
                column = 2 * (pol * LANES + lane) + part
                worst = max(worst, abs(values[column] - ref))
                worst_float = max(worst_float, abs(vals_f[column] - ref))
    checker.check(f"rsm {name} farrow", worst <= 1.0, f"fixed within {worst:.3f} LSB of float Lagrange")
    checker.check(f"rsm {name} float", worst_float < 1e-6, f"float model within {worst_float:.2e} LSB")
    checker.check(f"rsm {name} suspect", flag_errors == 0, f"{flag_errors} beats with a wrong suspect bit")


def main():
    checker = Checker("model_rsm")
    run_case(checker, "fast", 31, 1500, lambda b: int(STEP_MAX * 0.3), suspect_beats=(200, 777))
    run_case(checker, "swing", 32, 1500, lambda b: int(STEP_MAX * math.sin(b / 40.0)))
    # idle clocks drain the gearbox, so the overflow case has none
    run_case(checker, "overflow", 33, 300, lambda b: -STEP_MAX, idle=0.0)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
