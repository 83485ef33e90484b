#!/usr/bin/env python3
"""eq_conv of the MEQ and MUP in closed loop at the SNR of the BER target and 1 dB below, and on mixed outputs."""
import argparse
import os
import sys

import numpy as np

from common import OUT, SPC, Checker, main_guard

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "eq"))
import eq_stim as em  # noqa: E402
import refmodel  # noqa: E402

# Es/N0 where AWGN theory gives a pre-FEC bit error rate of 2e-2
TARGET_DB = {0: 6.25, 1: 12.71, 2: 18.4}
NAMES = {"qpsk": 0, "16qam": 1, "64qam": 2}
STATES = {"cma": 4, "rde": 6}
CMA_RADIUS = {0: 32768, 1: 42887, 2: 45472}
THRESHOLD = {0: 3580, 1: 5350, 2: 5750}

# decision delay as the equalizer testbench gives it: FOE, CPR decision and look-ahead beats
DECISION_DELAY = {4: 15, 8: 14, 16: 13, 32: 13, 64: 13}

GRAD = min(SPC, 16)
# the flag of an update shows 11 clocks after its beat left the MEQ
FLAG_DELAY = 11
# TIMEOUT_EQ_CMA after reset, one beat per clock, at most 6,000 beats
CMA_BEATS = min(6000, 4096 * 64 // SPC)
RDE_BEATS = 2000
MIXED_BEATS = 3000
# the output counts as mixed while the weaker sent polarization holds this share of its power
MIXED_SHARE = 0.25
SEPARATED_SHARE = 0.05


def slicer(v, mod):
    grid, levels = em.GRID[mod], em.ORDER[mod]
    index = np.clip(np.floor(v / (2.0 * grid) + levels / 2.0), 0, levels - 1)
    return (2 * index - (levels - 1)) * grid


def shaped(streams):
    pulse = em.rrc(0.2, 2, 16)
    up = np.zeros((len(streams), 2 * streams.shape[1]), complex)
    up[:, ::2] = streams
    half = len(pulse) // 2
    return np.array([np.convolve(row, pulse)[half:half + up.shape[1]] for row in up])


def four_streams(mod, nsym, snr, seed):
    """Two independent streams on each received polarization at equal power. No 2x2 equalizer can separate
    them, so every output stays a mix of two streams, as a fully mixed output of two polarizations is."""
    rng = np.random.default_rng(seed)
    sym = np.array([em.shaped(mod, nsym, rng)[0] for _ in range(2)]).reshape(4, nsym)
    sym[3] *= np.exp(1j * np.pi / 4)
    sig = shaped(sym)
    sig = np.array([sig[0] + sig[1], sig[2] + sig[3]]) / np.sqrt(2)
    return sym[:2], em.finish(sig, sym[:2], snr, rng)


def gaussian(mod, nsym, snr, seed):
    rng = np.random.default_rng(seed)
    sym = em.shaped(mod, nsym, rng)[0]
    power = np.mean(np.abs(sym) ** 2)
    noise = np.sqrt(power / 2) * (rng.standard_normal(sym.shape) + 1j * rng.standard_normal(sym.shape))
    return sym, em.finish(shaped(noise), sym, snr, rng)


def rotated(mod, nsym, snr, seed):
    """Both sent polarizations at 45 degrees onto the receiver's axes, Y a further 45 degrees in phase, so the
    start taps give two fully mixed outputs that CMA has to separate."""
    rng = np.random.default_rng(seed)
    sym = em.shaped(mod, nsym, rng)[0]
    sig = shaped(sym)
    sig[1] *= np.exp(1j * np.pi / 4)
    sig = np.array([sig[0] - sig[1], sig[0] + sig[1]]) / np.sqrt(2)
    return sym, em.finish(sig, sym, snr, rng)


def closed_loop(mod, rx, plan):
    """The model's MEQ and MUP clock by clock, one input beat per clock and the states of plan, recentering
    and re-seed on, with the decisions of the equalizer testbench's slicer fed back after the decision delay.
    Returns the output beats with their states and eq_conv in every clock."""
    states = [STATES[name] for name, beats in plan for _ in range(beats)]
    idle = " ".join(["0 0"] * (4 * SPC))
    if all(name == "cma" for name, _ in plan):
        return open_loop(mod, rx, states, idle)
    model = refmodel.Coprocess("mup", SPC, mod)
    pending, beats, conv = [], [], []
    try:
        for clock in range(len(states) + 40):
            if clock < len(states):
                beat = rx[:, clock * 2 * SPC:(clock + 1) * 2 * SPC]
                pairs = " ".join("%d %d" % (z.real, z.imag) for z in beat.ravel())
                valid, state = 1, states[clock]
            else:
                pairs, valid, state = idle, 0, states[-1]
            dec_valid, dec_beat, dec = 0, 0, " ".join(["0 0 1024 0"] * (2 * GRAD))
            if pending and pending[0][0] <= clock:
                _, dec_beat, y = pending.pop(0)
                dec_valid = 1
                dec = " ".join("%d %d 1024 0" % (slicer(y[p, n].real, mod), slicer(y[p, n].imag, mod))
                               for p in range(2) for n in range(GRAD))
            fields = model.step("%d %d 0 %d %d 1 1 %s %s" % (valid, state, dec_valid, dec_beat, pairs, dec))
            conv.append(int(fields[3]))
            if fields[0] == "1":
                end = fields.index("t") if "t" in fields else fields.index("q")
                values = np.array([float(v) for v in fields[9:end]])
                y = (values[0::2] + 1j * values[1::2]).reshape(2, SPC)
                pending.append((clock + DECISION_DELAY[SPC], int(fields[1]), y))
                beats.append((clock, state, y))
    finally:
        model.close()
    return beats, np.array(conv)


def open_loop(mod, rx, states, idle):
    """CMA alone needs no decisions, so the whole run goes to the model at once."""
    lines = []
    for clock in range(len(states) + 40):
        if clock < len(states):
            beat = rx[:, clock * 2 * SPC:(clock + 1) * 2 * SPC]
            pairs = " ".join("%d %d" % (z.real, z.imag) for z in beat.ravel())
            valid, state = 1, states[clock]
        else:
            pairs, valid, state = idle, 0, states[-1]
        lines.append("%d %d 0 0 0 1 1 %s %s" % (valid, state, pairs, " ".join(["0 0 1024 0"] * (2 * GRAD))))
    rows = refmodel.run("mup", SPC, mod, lines, [], os.path.join(OUT, "conv"))
    beats, conv = [], []
    for clock, fields in enumerate(rows):
        conv.append(int(fields[3]))
        if fields[0] == "1":
            end = fields.index("t") if "t" in fields else fields.index("q")
            values = np.array([float(v) for v in fields[9:end]])
            y = (values[0::2] + 1j * values[1::2]).reshape(2, SPC)
            beats.append((clock, states[min(clock, len(states) - 1)], y))
    return beats, np.array(conv)


def dispersion(y, mod, rde):
    """Per gradient lane of both outputs, as the MUP chapter defines it for CMA and RDE."""
    yi = np.round(y[:, :GRAD].real).astype(np.int64).ravel()
    yq = np.round(y[:, :GRAD].imag).astype(np.int64).ravel()
    s = yi * yi + yq * yq
    target = np.full(s.shape, CMA_RADIUS[mod], np.int64)
    if rde and mod:
        rings = np.array([2, 10, 18] if mod == 1 else [2, 10, 18, 26, 34, 50, 58, 74, 98], np.int64) * em.GRID[mod] ** 2
        index = np.zeros(s.shape, int)
        for i in range(len(rings) - 1):
            index[s >= (rings[i] + rings[i + 1]) // 2] = i + 1
        target = rings[index]
    r = np.clip(np.floor_divide(target + 32 - s, 64), -8192, 8191)
    return np.minimum(2047, np.where(r < 0, -r - 1, r))


def metric(beats, mod, rde):
    """F after every update, loaded by the first, with a sum a of the 2S dispersions counted twice."""
    lg = int(np.log2(GRAD))
    out, f = [], 0
    for k, (_, _, y) in enumerate(beats):
        a = 2 * int(dispersion(y, mod, rde).sum())
        f = a >> (lg - 2) if k == 0 else min(32767, f + (a >> (lg + 2)) - (f >> 4))
        out.append(f)
    return np.array(out)


def runs_below(values, threshold):
    count, out = 0, []
    for v in values:
        count = min(64, count + 1) if v < threshold else 0
        out.append(count == 64)
    return np.array(out)


def weaker_share(y, sym, first, count):
    """For each output over beats first.., the share of the weaker sent polarization in a least-squares fit
    of both sent polarizations at the best delay, and the stronger one's index."""
    head = -(-23 // (2 * SPC))
    out = []
    for p in range(2):
        segment = y[p, first * SPC:(first + count) * SPC]
        best = None
        for delay in range(-8, 9):
            start = first * SPC + head * SPC - 6 - delay
            if start < 0 or start + len(segment) > sym.shape[1]:
                continue
            basis = np.array([sym[0, start:start + len(segment)], sym[1, start:start + len(segment)]]).T
            gains = np.linalg.lstsq(basis, segment, rcond=None)[0]
            residual = np.mean(np.abs(segment - basis @ gains) ** 2)
            if best is None or residual < best[0]:
                best = (residual, np.abs(gains) ** 2)
        power = best[1]
        out.append((float(power.min() / power.sum()), int(np.argmax(power))))
    return out


def stats(values):
    return "F mean %.0f, sd %.0f, range %d to %d" % (values.mean(), values.std(), values.min(), values.max())


def converge(checker, name, delta, seed):
    """DGD of 0.7 symbols and a rotating state at the target's SNR plus delta: the flag must rise in EQ_CMA,
    on separated outputs, and equal the chapter's rule applied to the model's outputs."""
    mod = NAMES[name]
    snr = TARGET_DB[mod] + delta
    plan = [("cma", CMA_BEATS)] + ([("rde", RDE_BEATS)] if mod else [])
    nbeat = sum(beats for _, beats in plan)
    sym, rx = em.channel(mod, nbeat * SPC, snr, 0.7, 1e-5, seed)
    beats, conv = closed_loop(mod, rx, plan)
    tag = "%s %.2f dB" % (name, snr)
    y = np.concatenate([b[2] for b in beats], axis=1)
    cma = [b for b in beats if b[1] == STATES["cma"]]
    f = metric(cma, mod, False)
    flag = conv[[b[0] + FLAG_DELAY for b in cma]]
    rise = int(np.argmax(flag)) if flag.any() else None
    rule = runs_below(f, THRESHOLD[mod])
    tail = f[len(f) // 2:]
    detail = "P=%d, %s over the last %d CMA updates, threshold %d; eq_conv first at update %s of %d, high in %d" % (
        SPC, stats(tail), len(tail), THRESHOLD[mod], rise, len(cma), int(flag.sum()))
    if rise is not None and rise >= 64:
        share = weaker_share(y, sym, rise - 64, 64)
        detail += "; weaker sent polarization %.3f and %.3f of the outputs' power, on %d and %d" % (
            share[0][0], share[1][0], share[0][1], share[1][1])
        separated = all(s < SEPARATED_SHARE for s, _ in share) and share[0][1] != share[1][1]
    else:
        separated = False
    checker.check("%s eq_conv in EQ_CMA" % tag, rise is not None and separated, detail)
    # the change to EQ_RDE clears the count of the last updates in flight
    last = len(flag) - FLAG_DELAY if mod else len(flag)
    checker.check("%s eq_conv rule" % tag, np.array_equal(flag[:last], rule[:last]),
                  "%d of %d updates differ from the chapter's rule on the model's outputs" % (
                      int(np.sum(flag[:last] != rule[:last])), last))
    rde = [b for b in beats if b[1] == STATES["rde"]]
    if rde:
        g = metric(rde, mod, True)
        print("info %s RDE: %s over the last %d updates, eq_conv high in %d of %d (not used by the sequencer)" % (
            tag, stats(g[len(g) // 2:]), len(g) // 2, int(conv[[b[0] + FLAG_DELAY for b in rde]].sum()), len(rde)))


def never(checker, name, kind, delta, seed):
    """An output that stays mixed must never raise the flag in EQ_CMA."""
    mod = NAMES[name]
    snr = TARGET_DB[mod] + delta
    source = {"four streams": four_streams, "gaussian": gaussian}[kind]
    plan = [("cma", MIXED_BEATS)] + ([("rde", RDE_BEATS // 2)] if mod and kind == "four streams" else [])
    sym, rx = source(mod, sum(beats for _, beats in plan) * SPC, snr, seed)
    beats, conv = closed_loop(mod, rx, plan)
    cma = [b for b in beats if b[1] == STATES["cma"]]
    f = metric(cma, mod, False)
    flag = conv[[b[0] + FLAG_DELAY for b in cma]]
    checker.check("%s %s %.2f dB never" % (name, kind, snr), not flag.any(),
                  "P=%d, %s after update 200, threshold %d; eq_conv high in %d of %d updates" % (
                      SPC, stats(f[200:]), THRESHOLD[mod], int(flag.sum()), len(flag)))
    rde = [b for b in beats if b[1] == STATES["rde"]]
    if rde:
        g = metric(rde, mod, True)
        print("info %s %s %.2f dB RDE: %s over the last %d updates, eq_conv high in %d of %d (not used by the "
              "sequencer)" % (name, kind, snr, stats(g[len(g) // 2:]), len(g) // 2,
                              int(conv[[b[0] + FLAG_DELAY for b in rde]].sum()), len(rde)))


def separate(checker, name, delta, seed):
    """Fully mixed outputs at the start that CMA separates: the flag must stay low while they are mixed."""
    mod = NAMES[name]
    snr = TARGET_DB[mod] + delta
    sym, rx = rotated(mod, MIXED_BEATS * SPC, snr, seed)
    beats, conv = closed_loop(mod, rx, [("cma", MIXED_BEATS)])
    y = np.concatenate([b[2] for b in beats], axis=1)
    flag = conv[[b[0] + FLAG_DELAY for b in beats]]
    mixed = []
    for first in range(0, len(beats) - 64, 16):
        if max(s for s, _ in weaker_share(y, sym, first, 64)) > MIXED_SHARE:
            mixed.append(first + 63)
    early = [k for k in mixed if flag[k]]
    f = metric(beats, mod, False)
    checker.check("%s rotated %.2f dB" % (name, snr), bool(mixed) and not early,
                  "P=%d, outputs mixed at the end of %d windows of 64 updates (F %s there), eq_conv high at %d "
                  "of them, first high at update %s" % (SPC, len(mixed), "%d to %d" % (min(f[mixed]), max(f[mixed]))
                                                        if mixed else "-", len(early),
                                                        int(np.argmax(flag)) if flag.any() else None))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam,64qam", help="modulations that must converge")
    parser.add_argument("--mixed", default="qpsk,16qam,64qam", help="modulations whose mixed outputs must not")
    parser.add_argument("--name", default="model_conv")
    args = parser.parse_args()
    os.makedirs(OUT, exist_ok=True)
    checker = Checker(args.name)
    for name in [m for m in args.mods.split(",") if m]:
        for delta in (0.0, -1.0):
            converge(checker, name, delta, 11 + 7 * NAMES[name] + int(-delta))
    for name in [m for m in args.mixed.split(",") if m and m != "none"]:
        mod = NAMES[name]
        for delta in (0.0, 10.0):
            never(checker, name, "four streams", delta, 111 + 7 * mod + int(delta))
        never(checker, name, "gaussian", 0.0, 211 + 7 * mod)
        separate(checker, name, 10.0, 311 + 7 * mod)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
