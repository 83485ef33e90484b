#!/usr/bin/env python3
"""MEQ model against a whole-stream numpy convolution and the centre-spike rule."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

LANES = 2 * SPC
FILL = math.ceil(23 / LANES)
LATENCY = 7
GRAD = min(SPC, 16)


def tap_fields(taps, offset, valid):
    return [valid, offset] + [int(v) for t in taps for v in (t.real, t.imag)]


def main():
    checker = Checker("model_meq")
    rng = np.random.default_rng(70)
    beats = 600
    x = rng.integers(-300, 301, (2, beats * LANES)) + 1j * rng.integers(-300, 301, (2, beats * LANES))
    spike = np.zeros(60, complex)
    spike[7] = spike[3 * 15 + 7] = 1024
    random_taps = rng.integers(-60, 61, 60) + 1j * rng.integers(-60, 61, 60)
    plan = {0: (spike, 0), 150: (spike, 1), 250: (spike, -2), 350: (random_taps, 0), 450: (random_taps, 2)}

    rows, arrivals, active = [], [], []
    taps, offset = spike, 0
    b = 0
    suspect_beats = {100, 401}
    while b < beats:
        load = b in plan
        idle = rng.random() < 0.1
        fields = [0 if idle else 1, int(not idle and b in suspect_beats)]
        if load and not idle:
            taps, offset = plan[b]
            fields += tap_fields(taps, offset, 1)
        else:
            fields += tap_fields(taps, offset, 0)
        if idle:
            fields += [0] * 4 * LANES
        else:
            for p in range(2):
                for lane in range(LANES):
                    v = x[p, b * LANES + lane]
                    fields += [int(v.real), int(v.imag)]
            arrivals.append(len(rows))
            active.append((taps, offset))
            b += 1
        rows.append(" ".join(str(v) for v in fields))
    rows += [" ".join(str(v) for v in [0, 0] + tap_fields(taps, offset, 0) + [0] * 4 * LANES)] * (LATENCY + 2)

    out = run_unit("meq", 1, rows, "meq")
    got = [(c, r) for c, r in enumerate(out) if r[0] == "1"]
    want_clocks = [arrivals[k] + LATENCY for k in range(FILL, beats)]
    checker.check("meq latency", [c for c, _ in got] == want_clocks,
                  f"{len(got)} output beats, expected {len(want_clocks)} at input + {LATENCY}")

    saturated = sum(1 for _, r in got for v in r[3:r.index("w")] if abs(float(v)) >= 511)
    errors = spike_errors = beat_errors = suspect_errors = window_errors = 0
    for index, (clock, row) in enumerate(got):
        b = FILL + index
        taps, offset = active[b]
        values = [float(v) for v in row[3:row.index("w")]]
        syms = np.array(values).reshape(-1, 2) @ [1, 1j]
        window = np.array([float(v) for v in row[row.index("w") + 1:]]).reshape(-1, 2) @ [1, 1j]
        if int(row[2]) != index % (8192 // SPC):
            beat_errors += 1
        if int(row[1]) != int(any(k in suspect_beats for k in range(b - FILL, b + 1))):
            suspect_errors += 1
        for q in range(2):
            for e in range(2 * GRAD + 14):
                if window[q * (2 * GRAD + 14) + e] != x[q, b * LANES + e + 2 * offset - 19]:
                    window_errors += 1
        for p in range(2):
            for n in range(SPC):
                total = 0
                for q in range(2):
                    h = taps[(2 * p + q) * 15:(2 * p + q) * 15 + 15]
                    seg = x[q, b * LANES + 2 * n + 2 * offset - 19:b * LANES + 2 * n + 2 * offset - 4]
                    total += np.sum(h * seg)
                want = complex(max(-512, min(511, math.floor((total.real + 256) / 512))),
                               max(-512, min(511, math.floor((total.imag + 256) / 512))))
                if syms[p * SPC + n] != want:
                    errors += 1
                if taps is spike:
                    source = 2 * x[p, b * LANES + 2 * (n - 6 + offset)]
                    source = complex(min(511, max(-512, source.real)), min(511, max(-512, source.imag)))
                    if syms[p * SPC + n] != source:
                        spike_errors += 1
    checker.check("meq outputs", errors == 0,
                  f"{errors} symbols differ from the numpy butterfly, {saturated} saturated parts")
    checker.check("meq spike", spike_errors == 0,
                  f"{spike_errors} centre-spike outputs differ from twice the input symbol n - 6 + o")
    checker.check("meq beat number", beat_errors == 0, f"{beat_errors} wrong beat numbers")
    checker.check("meq suspect", suspect_errors == 0, f"{suspect_errors} wrong suspect bits")
    checker.check("meq window", window_errors == 0, f"{window_errors} window elements differ")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
