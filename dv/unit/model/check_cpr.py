#!/usr/bin/env python3
"""CPR model: exact against a numpy blind phase search written from the chapter, and symbol errors."""
import math
import os
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit
import scale_rule

B = 32
D, M, E = 57, 4, 4
GRAD = min(SPC, 16)
K = math.ceil(16 / SPC)
K_DEC = (GRAD + 15) // SPC
LATENCY = {4: (10, 17), 8: (11, 18), 16: (11, 19), 32: (12, 20), 64: (12, 21)}[SPC]
CPR_PA_LATENCY = {4: 38, 8: 39, 16: 39, 32: 40, 64: 40}[SPC]


def table(address):
    q, i = (address >> 8) & 3, address & 255
    c, s = round(1024 * math.cos(2 * math.pi * i / 1024)), round(1024 * math.sin(2 * math.pi * i / 1024))
    return [(c, s), (-s, c), (-c, -s), (s, -c)][q]


TEST = np.array([table(((b - B // 2) * 256 // B) % 1024) for b in range(B)])


def rs(value, shift, width):
    v = math.floor((value + (1 << (shift - 1))) / (1 << shift))
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, v))


def search(sym):
    """Per polarization: winners, decisions and distances for every symbol of the stream."""
    tc, ts = TEST[:, 0][None, :], TEST[:, 1][None, :]
    x, y = sym.real.astype(np.int64)[:, None], sym.imag.astype(np.int64)[:, None]
    ri = np.floor_divide(x * tc + y * ts, 1024)
    rq = np.floor_divide(y * tc - x * ts, 1024)
    li = 2 * np.clip(np.floor_divide(ri, 2 * D) + M // 2, 0, M - 1) - (M - 1)
    lq = 2 * np.clip(np.floor_divide(rq, 2 * D) + M // 2, 0, M - 1) - (M - 1)
    ei, eq = ri - li * D, rq - lq * D
    ai = np.minimum(np.where(ei >= 0, ei, -ei - 1) >> E, 7)
    aq = np.minimum(np.where(eq >= 0, eq, -eq - 1) >> E, 7)
    dist = np.minimum(ai * ai + aq * aq, 63)
    padded = np.vstack([np.zeros((16, B), np.int64), dist, np.zeros((16, B), np.int64)])
    window = np.array([padded[j:j + 33].sum(axis=0) for j in range(len(sym))])
    return np.argmin(window, axis=1), li * D, lq * D


def main():
    checker = Checker("model_cpr")
    rng = np.random.default_rng(99)
    beats = 500
    count = beats * SPC
    levels = np.array([-3, -1, 1, 3]) * D
    tx = rng.choice(levels, (2, count)) + 1j * rng.choice(levels, (2, count))
    walk = 0.6 + np.cumsum(rng.normal(0, 0.02, count))
    rx = tx * np.exp(1j * walk)[None, :] + rng.normal(0, 5, (2, count)) + 1j * rng.normal(0, 5, (2, count))
    rx = np.clip(np.round(rx.real), -512, 511) + 1j * np.clip(np.round(rx.imag), -512, 511)
    foe = [(int(round(1024 * math.cos(0.1 * k))), int(round(-1024 * math.sin(0.1 * k)))) for k in range(GRAD)]

    rows, arrivals = [], []
    suspect_beat = 250
    b = 0
    while b < beats:
        if rng.random() < 0.1:
            rows.append("0 0 0 " + " ".join(["0 0"] * (2 * SPC + GRAD)))
            continue
        fields = [1, b % (8192 // SPC), int(b == suspect_beat)]
        for p in range(2):
            for v in rx[p, b * SPC:(b + 1) * SPC]:
                fields += [int(v.real), int(v.imag)]
        for c, s in foe:
            fields += [c, s]
        rows.append(" ".join(str(v) for v in fields))
        arrivals.append(len(rows) - 1)
        b += 1
    rows += ["0 0 0 " + " ".join(["0 0"] * (2 * SPC + GRAD))] * (LATENCY[1] + 2)
    # LOCKED throughout and no DMP measure, so the target is E of 16QAM
    rows = [row + " 9 0 0" for row in rows]
    out = run_unit("cpr", 1, rows, "cpr", extra=["scale"])
    gains = np.array([[int(r[-2]), int(r[-1])] for r in out])
    out = [r[:-3] for r in out]

    # gain registers against the chapter's rule: a block of 2^14 / P counted beats, new gains 16 clocks
    # after its last beat
    want_gains = np.full((len(rows), 2), scale_rule.ONE)
    total, counted = [0, 0], 0
    for b in range(beats):
        if b == suspect_beat:
            continue
        for p in range(2):
            sym = rx[p, b * SPC:(b + 1) * SPC]
            total[p] += int(np.sum(sym.real.astype(np.int64) ** 2 + sym.imag.astype(np.int64) ** 2))
        counted += 1
        if counted == scale_rule.BLOCK_SYMBOLS // SPC:
            start = arrivals[b] + scale_rule.DELAY
            for p in range(2):
                want_gains[start:, p] = scale_rule.gain(total[p], scale_rule.target(1, 0, 0, 0, p))
            total, counted = [0, 0], 0
    checker.check("cpr gains", np.array_equal(gains, want_gains),
                  f"gains {sorted(set(gains.flatten().tolist()))} in {len(rows)} clocks, the chapter's rule gives "
                  f"{sorted(set(want_gains.flatten().tolist()))}")

    # the search sees the input after the multiply, with the gains of its arrival clock
    for b in range(beats):
        for p in range(2):
            a = gains[arrivals[b], p]
            for g in range(b * SPC, (b + 1) * SPC):
                rx[p, g] = scale_rule.multiply(rx[p, g].real, a) + 1j * scale_rule.multiply(rx[p, g].imag, a)

    mains = [(c, r) for c, r in enumerate(out) if r[0] == "1"]
    decs = [(c, r) for c, r in enumerate(out) if r[4] == "1"]
    want_main = [arrivals[m + K] + LATENCY[1] for m in range(beats - K)]
    want_dec = [arrivals[m + K_DEC] + LATENCY[0] for m in range(beats - K_DEC)]
    checker.check("cpr latency", [c for c, _ in mains] == want_main and [c for c, _ in decs] == want_dec,
                  f"{len(mains)} main and {len(decs)} decision beats at the chapter's {LATENCY[1]} and {LATENCY[0]} clocks")

    # numpy reference of the chapter
    errors = dec_errors = res_errors = suspect_errors = 0
    winners, quadrants = [], []
    for p in range(2):
        win, di, dq = search(rx[p])
        last, carry, quad = B // 2, 0, []
        for j in range(count):
            delta = win[j] - last
            carry = (carry + (1 if delta < -B // 2 else (-1 if delta > B // 2 else 0))) % 4
            last = win[j]
            quad.append(carry)
        winners.append((win, di, dq))
        quadrants.append(np.array(quad))
    got_syms = np.zeros((2, count), complex)
    for m, (c, r) in enumerate(mains):
        values = np.array([float(v) for v in r[6:6 + 4 * SPC]]).reshape(-1, 2) @ [1, 1j]
        suspect = int(any(suspect_beat == k for k in range(m - K, m + K + 1)))
        if int(r[2]) != suspect:
            suspect_errors += 1
        for p in range(2):
            win = winners[p][0]
            for j in range(SPC):
                g = m * SPC + j
                q, bh = quadrants[p][g], win[g]
                xi, xq = int(rx[p, g].real), int(rx[p, g].imag)
                for _ in range(q):
                    xi, xq = xq, -xi
                tc, ts = TEST[bh]
                want = complex(rs(xi * tc + xq * ts, 10, 10), rs(xq * tc - xi * ts, 10, 10))
                got_syms[p, g] = values[p * SPC + j]
                if values[p * SPC + j] != want:
                    errors += 1
                if p == 0 and j == 0:
                    t = (bh + B * q) % (4 * B)
                    phase = ((t - B // 2) % (4 * B)) * 65536 // (4 * B)
                    phase = phase - 65536 if phase >= 32768 else phase
                    if int(r[3]) != phase:
                        res_errors += 1
    for m, (c, r) in enumerate(decs):
        values = [float(v) for v in r[r.index("d") + 1:]]
        for p in range(2):
            win, di, dq = winners[p]
            for j in range(GRAD):
                g = m * SPC + j
                tc, ts = TEST[win[g]]
                fc, fs = foe[j]
                want = [di[g, win[g]], dq[g, win[g]], rs(fc * tc + fs * ts, 10, 12), rs(fs * tc - fc * ts, 10, 12)]
                got = values[4 * (p * GRAD + j):4 * (p * GRAD + j) + 4]
                if [int(v) for v in got] != [int(v) for v in want]:
                    dec_errors += 1
    checker.check("cpr outputs", errors == 0, f"{errors} main symbols differ from the numpy search")
    checker.check("cpr residual", res_errors == 0, f"{res_errors} residual words differ")
    checker.check("cpr decisions", dec_errors == 0, f"{dec_errors} decisions or total phasors differ")
    checker.check("cpr suspect", suspect_errors == 0, f"{suspect_errors} suspect bits differ (window of beats m-K to m+K)")

    # recovered symbols against the transmitted ones, one quadrant ambiguity allowed
    span = slice(200, (beats - K) * SPC - 200)
    best = None
    for k in range(4):
        sliced = np.clip(np.floor(got_syms[:, span].real / (2 * D)) * 2 + 1, -3, 3) * D + \
            1j * np.clip(np.floor(got_syms[:, span].imag / (2 * D)) * 2 + 1, -3, 3) * D
        ser = np.mean(sliced != tx[:, span] * (1j ** k))
        best = ser if best is None else min(best, ser)
    checker.check("cpr symbol errors", best < 1e-3, f"symbol error rate {best:.2e} with phase noise 0.02 rad per symbol")
    pilot_checks(checker)
    return checker.finish()


def pilot_checks(checker):
    """Pilot-aided mode: latency, mode tag, float twin and symbol errors on a framed QPSK stream."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr"))
    import run_cpr
    rng = np.random.default_rng(5)
    beats = 9 * 8192 // (8 * SPC)
    rx, expect, known, timebase, phasors, _ = run_cpr.frame_case(rng, 0, beats, (21, 14), 1, 2,
                                                                 [(0, "verify"), (50, "sync")])
    k_pa = -(-319 // SPC)
    g = -(-640 // SPC) + 2 * k_pa
    # The timebase is a level, as the FRM drives it, so an idle clock keeps the last beat's.
    # A beat takes the timebase of the clock two after it, when it leaves the CPR's input register.
    rows, arrivals, ports = [], [], []
    idle = "0 0 0 " + " ".join(["0 0"] * (2 * SPC + GRAD))
    level = (0, 0, 0, 0, 0)
    for b in range(beats):
        if rng.random() < 0.2:
            rows.append(idle + " 0 0 0 1 8 " + " ".join(str(v) for v in level) + " 0 6")
            ports.append(level)
        fields = [1, b % (8192 // SPC), 0]
        for p in range(2):
            fields += [int(v) for z in rx[b, p] for v in (z.real, z.imag)]
        fields += [int(v) for z in phasors[b] for v in (z.real, z.imag)]
        level = tuple(int(v) for v in timebase[b])
        rows.append(" ".join(str(v) for v in fields) + " 0 0 0 1 8 " + " ".join(str(v) for v in level) + " 0 6")
        ports.append(level)
        arrivals.append(len(rows) - 1)
    rows += [idle + " 0 0 0 1 8 " + " ".join(str(v) for v in level) + " 0 6"] * (40 + CPR_PA_LATENCY)
    ports += [level] * (40 + CPR_PA_LATENCY)
    fixed = run_unit("cpr", 0, rows, "cpr_pa", extra=["tb"])
    floating = run_unit("cpr", 0, rows, "cpr_pa_float", use_float=True, extra=["tb"])
    mains = [(c, r) for c, r in enumerate(fixed) if r[0] == "1"]
    want = [arrivals[m + k_pa] + CPR_PA_LATENCY for m in range(beats - k_pa)]
    checker.check("cpr pilot latency", [c for c, _ in mains] == want,
                  f"{len(mains)} main beats at K_PA = {k_pa} beats and {CPR_PA_LATENCY} clocks")
    taken = np.array([ports[arrivals[b] + 2][4] for b in range(beats)])
    runs = np.cumsum(taken == 3) - np.maximum.accumulate(np.where(taken != 3, np.cumsum(taken == 3), 0))
    want_mode = [int(runs[m + k_pa] >= g) for m in range(len(mains))]
    got_mode = [int(r[6]) for _, r in mains]
    checker.check("cpr pilot mode", got_mode == want_mode and sum(got_mode) > beats // 2,
                  f"{sum(got_mode)} pilot-aided beats of {len(mains)}, tag by the G = {g} beat rule")

    # float twin and the transmitted symbols
    spread, errors, count = 0.0, 0, 0
    for m, (c, r) in enumerate(mains):
        if r[6] != "1":
            continue
        a = np.array([float(v) for v in r[9:9 + 4 * SPC]]).reshape(-1, 2) @ [1, 1j]
        b = np.array([float(v) for v in floating[c][9:9 + 4 * SPC]]).reshape(-1, 2) @ [1, 1j]
        spread = max(spread, float(np.max(np.abs(a - b))))
        for p in range(2):
            sel = slice(m * SPC, (m + 1) * SPC)
            y = a[p * SPC:(p + 1) * SPC][~known[p][sel]]
            x = expect[p][sel][~known[p][sel]]
            errors += int(np.sum((np.sign(y.real) != np.sign(x.real)) | (np.sign(y.imag) != np.sign(x.imag))))
            count += len(x)
    checker.check("cpr pilot float twin", spread <= 3, f"largest difference {spread:.2f} LSB on pilot-aided beats")
    checker.check("cpr pilot symbol errors", count > 0 and errors / count < 2e-3,
                  f"{errors} errors on {count} payload symbols at 12 dB, no quadrant search")


if __name__ == "__main__":
    sys.exit(main_guard(main))
