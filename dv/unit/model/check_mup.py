#!/usr/bin/env python3
"""MUP with the MEQ in closed loop: first update exact against numpy, CMA convergence, DD pairing."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

LANES = 2 * SPC
GRAD = min(SPC, 16)
SYM = 9  # first symbol field of the driver's output line
EQ_CMA, EQ_DD = 4, 8


def rnd_sat(v, shift, width):
    r = math.floor((v + (1 << (shift - 1))) / (1 << shift))
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, r))


def signal(rng, beats):
    count = beats * SPC + 64
    syms = (rng.choice([-1, 1], (2, count)) + 1j * rng.choice([-1, 1], (2, count)))
    up = np.zeros((2, 2 * count), complex)
    up[:, 0::2] = syms
    freq = np.fft.fftfreq(2 * count, d=0.5)
    mag = np.abs(freq)
    rrc = np.where(mag <= 0.4, 1.0, np.where(mag <= 0.6, np.sqrt(0.5 * (1 + np.cos(np.pi / 0.2 * (mag - 0.4)))), 0.0))
    x = np.fft.ifft(np.fft.fft(up, axis=1) * rrc, axis=1)
    angle = 0.5
    mix = np.array([[math.cos(angle), -math.sin(angle)], [math.sin(angle), math.cos(angle)]]) @ x
    mix *= 64 / np.sqrt(np.mean(mix.real ** 2))
    mix += rng.normal(0, 3, mix.shape) + 1j * rng.normal(0, 3, mix.shape)
    return np.round(mix), syms


def line(valid, state, restart, pairs=None, dec=None):
    # recentering and re-seed off
    fields = [valid, state, restart, 0 if dec is None else 1, 0 if dec is None else dec[0], 0, 0]
    if pairs is None:
        fields += [0] * 4 * LANES
    else:
        for v in pairs:
            fields += [int(v.real), int(v.imag)]
    if dec is None:
        fields += [0] * 8 * GRAD
    else:
        for d, c in dec[1]:
            fields += [int(d.real), int(d.imag), int(c.real), int(c.imag)]
    return " ".join(str(v) for v in fields)


def start_taps():
    """Master taps after reset, from the MUP chapter, section Master taps."""
    master = np.zeros((4, 15, 2), np.int64)
    if SPC >= 32:
        master[0, :, 0] = master[3, :, 0] = np.array([-1, -3, 13, 12, -65, -23, 309, 540, 309, -23, -65, 12, 13, -3,
                                                      -1]) * 4096
    else:
        master[0, 7, 0] = master[3, 7, 0] = 2 ** 22
    return master


def sat(v, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, v))


def velocity_check(checker):
    """DD updates with the velocity register V against a numpy run of the chapter's arithmetic, with a hold
    and a TRACK_EN gap that must clear V, and the same stimulus with TRACK_EN low against the first-order
    update."""
    rng = np.random.default_rng(7)
    beats = 260
    x, _ = signal(rng, beats)
    clocks = beats + 40
    hold = range(120, 130)
    gap = range(190, 194)
    state = [3 if c in hold else EQ_DD for c in range(clocks)]
    track = [0 if c in gap else 1 for c in range(clocks)]
    pairs = [np.concatenate([x[0, b * LANES:(b + 1) * LANES], x[1, b * LANES:(b + 1) * LANES]]) for b in range(beats)]
    stream = [np.concatenate([p[:LANES] for p in pairs]), np.concatenate([p[LANES:] for p in pairs])]

    def stimulus(decisions, track_en):
        rows = []
        for c in range(clocks):
            fields = [1 if c < beats else 0, state[c], 0]
            dec = decisions.get(c)
            fields += [0, 0] if dec is None else [1, dec[0]]
            fields += [0, 0]
            for v in (pairs[c] if c < beats else np.zeros(2 * LANES)):
                fields += [int(v.real), int(v.imag)]
            for i in range(2 * GRAD):
                fields += [0, 0, 0, 0] if dec is None else [int(dec[1][i].real), int(dec[1][i].imag), 1024, 0]
            fields += [track_en * track[c], 4096, 4096]
            rows.append(" ".join(str(v) for v in fields))
        return rows

    # the first pass gives the clock and beat number of every MEQ output, which decisions do not change
    out = [r[:r.index("q")] for r in run_unit("mup", 0, stimulus({}, 1), "mup_velocity_beats")]
    outputs = [(c, int(r[1])) for c, r in enumerate(out) if r[0] == "1"]
    decisions, made = {}, {}
    for index, (c, beat) in enumerate(outputs):
        if c + 10 < clocks - 12:
            values = (128 * rng.choice([-1, 1], 2 * GRAD) + 128j * rng.choice([-1, 1], 2 * GRAD))
            decisions[c + 10] = (beat, values)
            made[c + 10] = index
    lg = int(math.log2(GRAD))
    sigma = lg - 1
    d8 = 6 - int(math.log2(SPC))
    shift_v, leak_v = sigma + 2 * d8, 14 + d8
    fill = math.ceil(23 / LANES)

    for track_en in (1, 0):
        tag = f"mup_velocity_{track_en}"
        out = [r[:r.index("q")] for r in run_unit("mup", 0, stimulus(decisions, track_en), tag)]
        master = start_taps()
        velocity = np.zeros((4, 15, 2), np.int64)
        want, applied, alive = {}, 0, 0
        for c in range(clocks):
            # a decision in clock q gives E = q + 2, M at the end of E + 4 and the taps on the port in E + 6
            q = c - 6
            on = track_en and track[c] and state[c] == EQ_DD
            if q in decisions and state[q] == EQ_DD:
                index = made[q]
                row = [r for k, r in enumerate(out) if k == outputs[index][0]][0]
                y = np.array([int(float(v)) for v in row[SYM:SYM + 4 * SPC]]).reshape(-1, 2)
                base = (fill + index) * LANES
                for f in range(4):
                    p, qq = divmod(f, 2)
                    for k in range(15):
                        g = 0
                        for n in range(GRAD):
                            d = decisions[q][1][p * GRAD + n]
                            e = complex(sat(int(d.real) - y[p * SPC + n][0], 12), sat(int(d.imag) - y[p * SPC + n][1], 12))
                            g += e * np.conj(stream[qq][base + 2 * n + k - 19])
                        for part, value in enumerate((int(g.real), int(g.imag))):
                            m, v = int(master[f, k, part]), int(velocity[f, k, part])
                            step = (v + 128) >> 8 if on else 0
                            if on:
                                velocity[f, k, part] = sat(v + ((value + (1 << (shift_v - 1))) >> shift_v) -
                                                           (v >> leak_v), 24)
                            master[f, k, part] = sat(m + (value >> sigma) + step - (m >> 16), 24)
                applied += 1
                alive += int(np.any(velocity != 0))
                want[c + 2] = [rnd_sat(int(v), 12, 12) for v in master.reshape(-1)]
            if not on:
                velocity[:] = 0
        got = {c: [int(float(v)) for v in r[r.index("t") + 1:]] for c, r in enumerate(out) if r[2] == "1" and c > 0}
        wrong = [c for c in want if got.get(c) != want[c]]
        checker.check(f"mup velocity track_en {track_en}", applied > 100 and not wrong,
                      f"{len(wrong)} of {applied} DD tap sets differ from numpy, first at clocks {wrong[:3]}"
                      + (f", V nonzero after {alive} updates" if track_en else ""))
        if track_en:
            checker.check("mup velocity alive", alive > 100,
                          f"V nonzero after {alive} of {applied} updates at P={SPC} (s_V {shift_v}, l_V {leak_v})")
            tracked = got
    differ = sum(1 for c in want if tracked.get(c) != got.get(c))
    checker.check("mup velocity effect", differ > 0, f"{differ} tap sets differ between TRACK_EN 1 and 0")


def main():
    checker = Checker("model_mup")
    rng = np.random.default_rng(101)
    beats = 4000
    x, _ = signal(rng, beats)
    rows = [line(0, EQ_CMA, 0)]
    beat_pairs = []
    for b in range(beats):
        pairs = np.concatenate([x[0, b * LANES:(b + 1) * LANES], x[1, b * LANES:(b + 1) * LANES]])
        beat_pairs.append(pairs)
        rows.append(line(1, EQ_CMA, 0, pairs))
    # DD with a decision for a beat number that was never stored
    missing = (beats + 50) % (8192 // SPC)
    phasor = [(complex(128, 128), complex(1024, 0))] * (2 * GRAD)
    first_dd = len(rows)
    rows += [line(0, EQ_DD, 0)] * 3
    rows.append(line(0, EQ_DD, 0, dec=(missing, phasor)))
    rows += [line(0, EQ_DD, 0)] * 12
    out = [r[:r.index("q")] for r in run_unit("mup", 0, rows, "mup")]

    sym_rows = [(c, r) for c, r in enumerate(out) if r[0] == "1"]
    tap_rows = [(c, r) for c, r in enumerate(out) if r[2] == "1"]
    first_sym = sym_rows[0][0]
    # spike at the first clock, then the first CMA update on the port 11 clocks after the first MEQ output
    checker.check("mup spike", tap_rows[0][0] == 0, f"first tap set in clock {tap_rows[0][0]}")
    first_update = next((c for c, _ in tap_rows if c > 0), None)
    checker.check("mup latency", first_update == first_sym + 11,
                  f"first update on the port in clock {first_update}, MEQ output in {first_sym} (loop of 18 clocks)")

    # first update exact: error from the MEQ output, gradient from the MEQ window of that beat
    r = sym_rows[0][1]
    y = np.array([float(v) for v in r[SYM:SYM + 4 * SPC]]).reshape(-1, 2) @ [1, 1j]
    fill = math.ceil(23 / LANES)
    stream = [np.concatenate([p[:LANES] for p in beat_pairs]), np.concatenate([p[LANES:] for p in beat_pairs])]
    base = fill * LANES
    master = np.zeros((4, 15), complex)
    # start taps from the MUP chapter, section Master taps
    if SPC >= 32:
        master[0] = master[3] = np.array([-1, -3, 13, 12, -65, -23, 309, 540, 309, -23, -65, 12, 13, -3, -1]) * 4096
    else:
        master[0, 7] = master[3, 7] = 2 ** 22
    sigma = 9 + int(math.log2(GRAD)) - 9
    errors = np.zeros((2, GRAD), complex)
    for p in range(2):
        for n in range(GRAD):
            v = y[p * SPC + n]
            s = int(v.real) ** 2 + int(v.imag) ** 2
            rr = max(-8192, min(8191, (32768 + 32 - s) >> 6))
            errors[p, n] = complex(rnd_sat(int(v.real) * rr, 8, 12), rnd_sat(int(v.imag) * rr, 8, 12))
    want = []
    for f in range(4):
        p, q = divmod(f, 2)
        for k in range(15):
            g = sum(errors[p, n] * np.conj(stream[q][base + 2 * n + k - 19]) for n in range(GRAD))
            m = master[f, k]
            re = int(m.real) + (int(g.real) >> sigma) - (int(m.real) >> 16)
            im = int(m.imag) + (int(g.imag) >> sigma) - (int(m.imag) >> 16)
            want += [rnd_sat(re, 12, 12), rnd_sat(im, 12, 12)]
    got = [int(float(v)) for v in dict(tap_rows)[first_update][dict(tap_rows)[first_update].index("t") + 1:]]
    checker.check("mup first update", got == want, f"{sum(a != b for a, b in zip(got, want))} of 120 tap parts differ")

    # CMA convergence: output modulus at the CMA radius, and each output on one polarization
    tail = np.array([[float(v) for v in row[SYM:SYM + 4 * SPC]] for _, row in sym_rows[-800:]]).reshape(-1, 2 * SPC, 2)
    out_x = (tail[:, :SPC, 0] + 1j * tail[:, :SPC, 1]).ravel()
    spread = np.std(np.abs(out_x) ** 2) / 32768
    checker.check("mup cma modulus", abs(np.mean(np.abs(out_x) ** 2) / 32768 - 1) < 0.1 and spread < 0.25,
                  f"mean |y|^2 {np.mean(np.abs(out_x) ** 2):.0f} against 32768, spread {spread:.3f}")
    conv = [int(row[3]) for c, row in sym_rows if c <= first_dd]
    checker.check("mup eq_conv", conv[-1] == 1, f"eq_conv {conv[-1]} at the end of EQ_CMA, first set at output beat "
                  f"{conv.index(1) if 1 in conv else None}")

    # flag from the dispersion of every output beat: F loaded by the first update, count at E+5, flag at E+6
    metric, count, want_conv = 0, 0, {}
    for k, (c, row) in enumerate(sym_rows):
        y = np.array([int(float(v)) for v in row[SYM:SYM + 4 * SPC]]).reshape(-1, 2)
        total = 0
        for p in range(2):
            for n in range(GRAD):
                yi, yq = y[p * SPC + n]
                rr = max(-8192, min(8191, (32768 + 32 - yi * yi - yq * yq) >> 6))
                total += 2 * min(2047, -rr - 1 if rr < 0 else rr)
        lg = int(math.log2(GRAD))
        metric = total >> (lg - 2) if k == 0 else min(32767, metric + (total >> (lg + 2)) - (metric >> 4))
        count = (1 if k == 0 else min(64, count + 1)) if metric < 3580 else 0
        want_conv[c + 11] = int(count == 64)
    wrong = [c for c, v in want_conv.items() if c < len(out) and int(out[c][3]) != v and c < first_dd]
    checker.check("mup eq_conv metric", not wrong, f"{len(wrong)} of {len(want_conv)} clocks differ from the "
                  f"dispersion sum, first at {wrong[:3]}")
    flag = [int(out[c][3]) for c in (first_dd, first_dd + 1)]
    checker.check("mup eq_conv clear", flag == [1, 0], f"eq_conv {flag} in the clock of the change to EQ_DD and after")
    dropped = int(out[-1][4])
    checker.check("mup dd pairing", dropped == 1, f"{dropped} decisions dropped (one for an unseen beat number)")
    velocity_check(checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
