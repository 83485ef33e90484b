#!/usr/bin/env python3
"""DMP model against brute-force max-log LLRs and a float noise variance."""
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

GRID = {0: 128, 1: 57, 2: 28}
BITS = {0: 1, 1: 2, 2: 3}
LATENCY = 8
CLOSE_BEAT = 32
SUPERFRAMES = 7
FIRST_START = 100
# frm_sync is low for a few clocks twice, from the beats given: in the middle of
# a superframe, and between a frame start and its apply beat
UNSYNCED = ((FIRST_START + (2 * 8192 + 2816) // SPC, 12), (FIRST_START + 5 * 8192 // SPC + 2, 3))
COMP_MAX = 255
LLR_CAP = 7
# clocks from a beat to the cap compares that see its compression in the open measurement
OPEN_LAG = 1


def gray_labels(bits):
    side = 2 ** bits
    return [format(i ^ (i >> 1), f"0{bits}b") for i in range(side)]


def brute_metric(y, bits, d):
    """Max-log metric (min over bit 1 minus min over bit 0 of squared distance) over 2D, per bit."""
    side = 2 ** bits
    labels = gray_labels(bits)
    points = [(2 * i - (side - 1)) * d for i in range(side)]
    out = []
    for b in range(bits):
        one = min((y - x) ** 2 for x, lab in zip(points, labels) if lab[b] == "1")
        zero = min((y - x) ** 2 for x, lab in zip(points, labels) if lab[b] == "0")
        out.append((one - zero) / (2 * d))
    return out


def in_reach(y, bits, d, bit, metric, reach):
    """True when a level on the side of y, above |y| by at most reach, carries the other value of the bit
    than the decision, so that a compressed point of that level could have given y."""
    if bit == 0 or metric == 0:
        return False
    side = 2 ** bits
    labels = gray_labels(bits)
    decided = "0" if metric > 0 else "1"
    for i in range(side):
        x = (2 * i - (side - 1)) * d
        if (x > 0) != (y >= 0) or not 0 < abs(x) - abs(y) <= reach:
            continue
        if labels[i][bit] != decided:
            return True
    return False


def recip(index):
    return int(round(2 ** 20 / (257 + 2 * index)))


def mantissa(x):
    e = x.bit_length() - 1
    return ((x << 7) >> e) & 0x7F


def fixed_mean(total, count):
    en = count.bit_length() - 1
    k = max(0, total.bit_length() - 1 - 15) if total else 0
    shift = 13 + en - k
    return min(65535, ((total >> k) * recip(mantissa(count))) >> shift)


def fixed_scale(var, d):
    e = var.bit_length() - 1
    return min(65535, (4 * d * recip(mantissa(var))) >> e)


def stimulus(mod, seed, beats):
    rng = np.random.default_rng(seed)
    d = GRID[mod]
    side = 2 ** BITS[mod]
    amp = (side - 1) * d
    sigma = (8.0, 18.0)
    lines, beats_in, syncs = [], [], []
    pos = (8192 - FIRST_START * SPC) % 8192
    sent = 0
    while sent < beats:
        sync = int(not any(first <= sent < first + length for first, length in UNSYNCED))
        syncs.append(sync)
        if rng.random() < 0.1:
            lines.append(f"0 0 0 {sync} " + " ".join(["0 0 0 0 0"] * 2 * SPC))
            beats_in.append(None)
            continue
        start = pos == 0
        force = int(rng.random() < 0.02)
        fields = [1, int(start), force, sync]
        syms = []
        for p in range(2):
            for lane in range(SPC):
                at = pos + lane
                known = at < 64 or at % 32 == 0
                erase = int(rng.random() < 0.03)
                if known:
                    ref = int(rng.integers(0, 4))
                    ci = -amp if ref & 1 else amp
                    cq = -amp if ref & 2 else amp
                    re = int(np.clip(round(ci + rng.normal(0, sigma[p])), -512, 511))
                    im = int(np.clip(round(cq + rng.normal(0, sigma[p])), -512, 511))
                elif rng.random() < 0.5:
                    ref = 0
                    re, im = (int(v) for v in rng.integers(-512, 512, 2))
                else:
                    ref = 0
                    re = int(np.clip((2 * rng.integers(0, side) - side + 1) * d + rng.normal(0, 20), -512, 511))
                    im = int(np.clip((2 * rng.integers(0, side) - side + 1) * d + rng.normal(0, 20), -512, 511))
                fields += [re, im, erase, int(known), ref]
                syms.append((re, im, erase, int(known), ref))
        lines.append(" ".join(str(v) for v in fields))
        beats_in.append((start, force, syms))
        pos = (pos + SPC) % 8192
        sent += 1
    for _ in range(LATENCY):
        lines.append("0 0 0 1 " + " ".join(["0 0 0 0 0"] * 2 * SPC))
        beats_in.append(None)
        syncs.append(1)
    return lines, beats_in, syncs


def expected(mod, beats_in, syncs):
    """Scale and measured flags per valid beat and the monitor updates, from the rules of the DMP chapter."""
    d = GRID[mod]
    amp = (2 ** BITS[mod] - 1) * d
    scale = [16 * d, 16 * d]
    var = [1024, 1024]
    sig = [0, 0]
    err = [0, 0]
    power = [0, 0]
    count = [0, 0]
    comp, reach = [0, 0], [0, 0]
    pending = None
    since = -1
    # counted symbols in the open sums, some before a clock out of sync, clean result waiting, scale measured
    has, mixed, fresh, measured = [False] * 2, [False] * 2, [False] * 2, [False] * 2
    scales, monitors, floats, released = [], [], [], []
    # compression of the open measurement after every clock
    history = []
    for clock, (beat, sync) in enumerate(zip(beats_in, syncs)):
        opened = history[clock - OPEN_LAG] if clock >= OPEN_LAG else (0, 0)
        if beat is None:
            history.append(tuple(comp))
            if not sync:
                mixed = [m or h for m, h in zip(mixed, has)]
                fresh, measured = [False] * 2, [False] * 2
            continue
        start, _, syms = beat
        mon = None
        if start:
            fresh = [not mixed[p] and count[p] >= 64 for p in range(2)]
            has, mixed = [False] * 2, [False] * 2
            pending = []
            for p in range(2):
                if count[p] >= 64:
                    v = max(1, fixed_mean(err[p], count[p]))
                    pending.append((fixed_scale(v, d), v, fixed_mean(power[p], count[p]), 2 * comp[p]))
                    exact = err[p] / (2 * count[p])
                    floats.append((v, exact, fixed_scale(v, d), d * 2 ** 14 / exact))
                else:
                    pending.append((scale[p], var[p], sig[p], reach[p]))
            err, power, count, comp = [0, 0], [0, 0], [0, 0], [0, 0]
            since = 0
        elif since >= 0:
            since += 1
        if since == CLOSE_BEAT:
            for p in range(2):
                scale[p], var[p], sig[p], reach[p] = pending[p]
                measured[p] = measured[p] or fresh[p]
            mon = (sig[0], var[0], sig[1], var[1])
            since = -1
        for p in range(2):
            for lane in range(SPC):
                re, im, erase, known, ref = syms[p * SPC + lane]
                if known and not erase:
                    ci = -amp if ref & 1 else amp
                    cq = -amp if ref & 2 else amp
                    err[p] += (re - ci) ** 2 + (im - cq) ** 2
                    power[p] += re * re + im * im
                    count[p] += 1
                    has[p] = True
                    short = max(0, ci - re if ci > 0 else re - ci, cq - im if cq > 0 else im - cq)
                    comp[p] = max(comp[p], min(COMP_MAX, short))
        if not sync:
            mixed = [m or h for m, h in zip(mixed, has)]
            fresh, measured = [False] * 2, [False] * 2
        history.append(tuple(comp))
        scales.append((tuple(scale), tuple(max(r, 2 * c) for r, c in zip(reach, opened))))
        monitors.append(mon)
        released.append(tuple(measured))
    return scales, monitors, floats, released


def check_mod(checker, mod):
    name = ["qpsk", "16qam", "64qam"][mod]
    bits, d = BITS[mod], GRID[mod]
    beats = SUPERFRAMES * 8192 // SPC + 200
    lines, beats_in, syncs = stimulus(mod, 40 + mod, beats)
    out = run_unit("dmp", mod, lines, f"dmp_{name}", extra=["sync"])
    out_float = run_unit("dmp", mod, lines, f"dmp_{name}_float", use_float=True, extra=["sync"])
    scales, monitors, floats, released = expected(mod, beats_in, syncs)

    # metric table against brute force over the full 10-bit range
    from_table = 0
    for y in range(-512, 512):
        brute = brute_metric(y, bits, d)
        if any(abs(v - round(v)) > 1e-9 for v in brute):
            from_table += 1
    checker.check(f"{name} metric integer", from_table == 0, "max-log metric over 2D is an integer for every y")

    # latency and LLRs
    mismatches = latency_errors = float_far = mon_errors = kept = capped = 0
    checked = unmeasured = 0
    index = 0
    for clock, row in enumerate(out):
        source = clock - LATENCY
        valid = row[0] == "1"
        should = source >= 0 and beats_in[source] is not None
        if valid != should:
            latency_errors += 1
            continue
        if not valid:
            if row[2] == "1":
                mon_errors += 1
            continue
        start, force, syms = beats_in[source]
        erase = [int(v) for v in row[7:7 + 2 * SPC]]
        llrs = [float(v) for v in row[7 + 2 * SPC:]]
        llrs_float = [float(v) for v in out_float[clock][7 + 2 * SPC:]]
        if int(row[1]) != int(start):
            mismatches += 1
        mon = monitors[index]
        if (mon is not None) != (row[2] == "1") or (mon is not None and tuple(int(float(v)) for v in row[3:7]) != mon):
            mon_errors += 1
        for p in range(2):
            scale = scales[index][0][p]
            for lane in range(SPC):
                idx = p * SPC + lane
                re, im, er, known, _ = syms[idx]
                # a known corner reaches every boundary above it
                reach = 2 * COMP_MAX if known else scales[index][1][p]
                gone = er or force or not released[index][p]
                unmeasured += int(not er and not force and not released[index][p])
                if erase[idx] != int(bool(gone)):
                    mismatches += 1
                want = [0] * 6
                if not gone:
                    coords = [re] * bits + [im] * bits
                    metric = brute_metric(re, bits, d) + brute_metric(im, bits, d)
                    for s, t in enumerate(metric):
                        product = int(round(t)) * scale
                        want[s] = max(-15, min(15, (product + 8192) >> 14))
                        # 0 is left for an erasure
                        if want[s] == 0:
                            want[s] = -1 if product < 0 else 1
                            kept += 1
                        if in_reach(coords[s], bits, d, s % bits, t, reach) and abs(want[s]) > LLR_CAP:
                            want[s] = LLR_CAP if want[s] > 0 else -LLR_CAP
                            capped += 1
                got = llrs[idx * 6:idx * 6 + 6]
                if [int(v) for v in got] != want:
                    mismatches += 1
                if any(abs(a - b) > 1.0 + 1e-9 for a, b in zip(llrs_float[idx * 6:idx * 6 + 6], want)):
                    float_far += 1
                checked += 1
        index += 1
    checker.check(f"{name} latency", latency_errors == 0 and index == len(scales),
                  f"{latency_errors} beats off the {LATENCY}-clock latency, {index} of {len(scales)} beats out")
    checker.check(f"{name} llr", mismatches == 0, f"{mismatches} mismatches in {checked} symbols against brute force")
    checker.check(f"{name} llr sign kept", kept > 0, f"{kept} LLRs that round to 0 given +-1 by their sign")
    if bits > 1:
        checker.check(f"{name} llr cap", capped > 0, f"{capped} LLRs held at +-{LLR_CAP} because a compressed "
                      "point of a level above could have given them")
    # both spans of symbols erased for their scale must show up, and LLRs both before and after them
    spans = sum(1 for a, b in zip(released, released[1:]) if a != b)
    checker.check(f"{name} scale erasure", unmeasured > 0 and spans >= 5,
                  f"{unmeasured} symbols erased for a scale not measured since the last clock out of sync, "
                  f"{spans} changes of the flags")
    checker.check(f"{name} monitors", mon_errors == 0, f"{mon_errors} monitor pulses or values differ")
    checker.check(f"{name} float llr", float_far == 0, f"{float_far} float-model symbols more than 1 LSB away")

    # table mean and scale against float division
    # bound: two 7-bit table lookups (1/256 each) and the floors of the mean and scale
    worst = 0.0
    for var_fixed, var_float, scale_fixed, scale_float in floats:
        var_bound = 2 / 256 + 1 / var_float
        scale_bound = var_bound + 1 / 256 + 1 / scale_float
        worst = max(worst, abs(var_fixed / var_float - 1) / var_bound,
                    abs(scale_fixed / scale_float - 1) / scale_bound)
    checker.check(f"{name} variance", len(floats) > 0 and worst <= 1.0,
                  f"table mean and scale at {100 * worst:.0f} % of their rounding bound over {len(floats)} updates")


def main():
    checker = Checker("model_dmp")
    for mod in (0, 1, 2):
        check_mod(checker, mod)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
