#!/usr/bin/env python3
"""FE model against float targets: skew, DC, AGC level, I/Q orthogonality, clips, suspect."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

LANES = 2 * SPC
FILL = math.ceil(16 / LANES)
WINDOW = max(1, 32 // SPC)
JOIN = max(10, int(math.log2(LANES)) + 6 + (1 if WINDOW > 1 else 0))
TARGET = 64.0 ** 2


def tributaries(rng, beats, delays, drop=None):
    count = beats * LANES + 64
    r1 = rng.normal(0, 22, count)
    r2 = rng.normal(0, 22, count)
    phi = math.radians(12)
    clean = [r1 + 5, 0.7 * (r2 * math.cos(phi) - r1 * math.sin(phi)) - 3, 1.4 * r1 - 2, 1.1 * r2 + 4]
    codes = []
    for t in range(4):
        # tributary t arrives delays[t] samples late
        shifted = np.roll(clean[t], delays[t])
        spikes = rng.random(count) < 0.002
        shifted[spikes] = rng.choice([-300.0, 300.0], int(np.sum(spikes)))
        if drop is not None:
            start, length = drop
            shifted[start * LANES:(start + length) * LANES] = 0
        codes.append(np.clip(np.round(shifted), -128, 127).astype(int)[:beats * LANES])
    return codes


def stimulus(rng, codes, beats, skew, los_level=64, idle=0.1, clear_rate=0.0):
    lines = [f"cfg {' '.join(str(s) for s in skew)} {los_level}"]
    arrivals, clears = [], []
    clock = 0
    b = 0
    while b < beats:
        clear = int(rng.integers(1, 16)) if rng.random() < clear_rate else 0
        if clear:
            clears.append((clock, clear))
        if rng.random() < idle:
            lines.append(f"0 {clear} " + " ".join(["0"] * 4 * LANES))
        else:
            fields = [1, clear]
            for t in range(4):
                fields += codes[t][b * LANES:(b + 1) * LANES].tolist()
            lines.append(" ".join(str(v) for v in fields))
            arrivals.append(clock)
            b += 1
        clock += 1
    lines += ["0 0 " + " ".join(["0"] * 4 * LANES)] * (JOIN + 8)
    return lines, arrivals, clears


def outputs(rows):
    beats, clocks = [], []
    for clock, row in enumerate(rows):
        if row[0] == "1":
            values = np.array([float(v) for v in row[8:]])
            beats.append((int(row[1]), values))
            clocks.append(clock)
    return beats, clocks


def converged_checks(checker):
    rng = np.random.default_rng(21)
    beats = 4000
    delays = [0, 3, -2, 5]
    codes = tributaries(rng, beats, delays)
    lines, arrivals, clears = stimulus(rng, codes, beats, delays, clear_rate=0.01)
    rows = run_unit("fe", 1, lines, "fe_main")
    rows_float = run_unit("fe", 1, lines, "fe_main_float", use_float=True)
    out, clocks = outputs(rows)
    out_float, _ = outputs(rows_float)

    # latency: beat b leaves J + 2 clocks after beat b + W arrives
    want = [arrivals[b + WINDOW] + JOIN + 2 for b in range(FILL, len(arrivals) - WINDOW)]
    checker.check("fe latency", clocks == want,
                  f"{len(clocks)} output beats, expected {len(want)} at the arrival {WINDOW} beats later + {JOIN + 2}")

    tail = np.stack([v for _, v in out[-1500:]])
    tail_float = np.stack([v for _, v in out_float[-1500:]])
    # columns: pol * 2P + lane, each I then Q
    xi = tail[:, 0:4 * SPC:2].ravel()
    xq = tail[:, 1:4 * SPC:2].ravel()
    yi = tail[:, 4 * SPC::2].ravel()
    yq = tail[:, 4 * SPC + 1::2].ravel()
    for name, part in (("XI", xi), ("XQ", xq), ("YI", yi), ("YQ", yq)):
        level = 10 * math.log10(np.mean(part ** 2) / TARGET)
        checker.check(f"fe level {name}", abs(level) < 0.5, f"power {level:+.2f} dB from 64^2")
        checker.check(f"fe dc {name}", abs(np.mean(part)) < 1.5, f"mean {np.mean(part):+.2f} LSB")
    for name, i, q in (("X", xi, xq), ("Y", yi, yq)):
        rho = np.mean(i * q) / math.sqrt(np.mean(i ** 2) * np.mean(q ** 2))
        checker.check(f"fe orthogonal {name}", abs(rho) < 0.03, f"I/Q correlation {rho:+.4f}")

    # skew removed: XI and YI carry the same sequence, as do XQ and YQ
    def corr(a, b, lag):
        a, b = a[8:-8], np.roll(b, lag)[8:-8]
        return np.mean(a * b) / math.sqrt(np.mean(a ** 2) * np.mean(b ** 2))
    for name, a, b in (("I", xi, yi), ("Q", xq, yq)):
        peak = corr(a, b, 0)
        side = max(abs(corr(a, b, 1)), abs(corr(a, b, -1)))
        checker.check(f"fe skew {name}", peak > 0.85 and side < 0.2, f"lag 0 {peak:.3f}, lag 1 {side:.3f}")

    diff = np.sqrt(np.mean((tail - tail_float) ** 2))
    checker.check("fe float", diff < 1.0, f"fixed against float RMS difference {diff:.3f} LSB")

    # clip counters: counts read at clears plus the final count equal the clipped codes
    clipped = [int(np.sum((c == 127) | (c == -128))) for c in codes]
    last = [int(v) for v in rows[-1][4:8]]
    read = [0, 0, 0, 0]
    for clock, mask in clears:
        for t in range(4):
            if mask >> t & 1:
                read[t] += int(rows[clock][4 + t])
    total = [r + f for r, f in zip(read, last)]
    checker.check("fe clip count", total == clipped and sum(clipped) > 0,
                  f"read plus final {total}, clipped codes {clipped}, {len(clears)} clears")


def dropout_checks(checker):
    rng = np.random.default_rng(22)
    beats = 1500
    drop = (700, 3)
    codes = tributaries(rng, beats, [0, 0, 0, 0], drop=drop)
    lines, arrivals, _ = stimulus(rng, codes, beats, [0, 0, 0, 0])
    rows = run_unit("fe", 1, lines, "fe_drop")
    out, _ = outputs(rows)
    flags = [f for f, _ in out]
    # output k carries raw beat k + FILL
    first = drop[0] - 1 - FILL
    last = drop[0] + drop[1] - 1 + 96 - FILL
    missing = [k for k in range(first, last + 1) if not flags[k]]
    checker.check("fe dropout erased", not missing,
                  f"beats {first} to {last} around the dropout suspect, {len(missing)} missing")
    quiet = flags[300:first - 20]
    checker.check("fe quiet", not any(quiet), f"{sum(quiet)} suspect beats in steady signal")

    # long loss: los rises and clears, settled follows, 96·2^E beats after los clears
    settle = 96 << max(0, 7 - int(math.log2(LANES)))
    start = max(1000, settle + 200)
    beats = start + 500 + settle + 500
    codes = tributaries(rng, beats, [0, 0, 0, 0], drop=(start, 500))
    lines, arrivals, _ = stimulus(rng, codes, beats, [0, 0, 0, 0])
    rows = run_unit("fe", 1, lines, "fe_los")
    los = [int(r[2]) for r in rows]
    settled = [int(r[3]) for r in rows]
    c_drop = arrivals[start]
    ok = los[arrivals[start - 100]] == 0 and settled[arrivals[start - 100]] == 1 and los[arrivals[start + 400]] == 1 \
        and settled[arrivals[start + 400]] == 0 and los[-1] == 0 and settled[-1] == 1
    rise = next((c for c in range(c_drop, len(los)) if los[c]), None)
    checker.check("fe los", ok and rise is not None and rise < arrivals[start + 100],
                  f"los 0 before the loss, 1 inside, 0 after, risen {rise - c_drop if rise else None} clocks in")
    checker.check("fe los start", los[0] == 1, "los is set out of reset")


def main():
    checker = Checker("model_fe")
    converged_checks(checker)
    dropout_checks(checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
