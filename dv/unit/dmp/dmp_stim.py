#!/usr/bin/env python3
"""Stimulus of the dmp test, with its expected beats from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

GRID = {0: 128, 1: 57, 2: 28}
CORNER = {0: 128, 1: 171, 2: 196}
BITS = {0: 1, 1: 2, 2: 3}
MIN_COUNT = 64
# index of the apply beat after a frame start
CLOSE = 32
# the pipeline empties within this many idle clocks
DRAIN = 16
# LLR magnitude of a bit that a compressed point could have flipped
LLR_CAP = 7


def model_beats(spc, lines, qam64, work):
    """Output beats of the C++ model in order: tdata, tuser, mon, noise_var, sig_pow as the ports pack them."""
    lanes = 2 * spc
    idle = "0 0 0 0 0 1 " + " ".join(["0 0 0 0 0"] * lanes)
    options = ["restart", "modfield", "sync"] + ([] if qam64 else ["noqam64"])
    rows = refmodel.run("dmp", spc, 0, lines + [idle] * DRAIN, options, work)
    beats = []
    for row in rows:
        values = [int(v) for v in row]
        if not values[0]:
            continue
        start, mon = values[1], values[2]
        sig = (values[3], values[5])
        var = (values[4], values[6])
        erase = values[7:7 + lanes]
        llr = values[7 + lanes:]
        if len(llr) != 6 * lanes:
            raise SystemExit(f"FAIL dmp: model beat of {len(llr)} LLRs")
        tdata = 0
        tuser = start
        for idx in range(lanes):
            tuser |= erase[idx] << (1 + idx)
            for slot in range(6):
                tdata |= (llr[6 * idx + slot] & 0x1F) << (idx * 30 + 5 * slot)
        beats.append((tdata, tuser, mon, var[0] | (var[1] << 16), sig[0] | (sig[1] << 16)))
    return beats


def pack_data(data):
    word = 0
    for idx, (i, q) in enumerate(data):
        word |= ((i & 0x3FF) | ((q & 0x3FF) << 10)) << (20 * idx)
    return word


def bits(flags):
    word = 0
    for n, flag in enumerate(flags):
        word |= int(bool(flag)) << n
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--qam64", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    spc = args.spc
    rng = np.random.default_rng(args.seed)
    stim = []
    lines = []
    beats = [0]
    counted = [[0, 0]]

    def emit_idle(count, mod, restart_first=False, sync=1):
        for n in range(count):
            acq = 1 if (restart_first and n == 0) else 0
            stim.append(f"0 {acq} 0 0 {sync} 0 {mod} 0 0 0 0")
            lines.append(f"{acq} {mod} 0 0 0 {sync} " + " ".join(["0 0 0 0 0"] * (2 * spc)))

    def emit_beat(mod, force, start, data, erase, known, ref, sync=1, acq=0):
        stim.append("0 %d 1 %d %d %d %d %x %x %x %x" % (
            acq, force, sync, start, mod, pack_data(data), bits(erase), bits(known), bits(ref)))
        lanes = [f"{i} {q} {int(e)} {int(k)} {ref[2 * idx] | (ref[2 * idx + 1] << 1)}"
                 for idx, ((i, q), e, k) in enumerate(zip(data, erase, known))]
        lines.append(f"{acq} {mod} 1 {start} {force} {sync} " + " ".join(lanes))
        beats[0] += 1
        if start:
            counted[0] = [0, 0]
        for idx in range(2 * spc):
            if known[idx] and not erase[idx]:
                counted[0][idx // spc] += 1

    def frame(mod, beats, noise, erase_rate=0.1, known_lanes=(0, 3), force_rate=0.05,
              known_erase=None, idle_rate=0.2, dropout=None, wild=False, extra_known=0.02,
              unsynced=(), quiet=(), restart_at=None, restart_idle=False, squeeze=0.0,
              training=None, burst=None, sent=None):
        """One short frame: start beat, then beats with known symbols in fixed lanes. frm_sync is low
        in the clocks of the beats numbered in unsynced, known_erase may give a rate per
        polarization, and the beats numbered in quiet have every symbol erased. acq_restart pulses
        with beat restart_at, or in an idle clock right after it with restart_idle. With squeeze, a
        third of the outermost levels are moved towards the centre, as the ADC clipping does, the
        payload by up to squeeze grid steps and the known corners by up to one, which keeps the
        variance low enough for LLRs at full magnitude. With training, every lane of the first
        training beats is known and no other symbol is. A burst (until, low, high) pulls every
        outermost level of the beats before until towards the centre by low to high LSB, and sent
        collects the levels of those beats."""
        shape = 1 if (mod == 2 and not args.qam64) else mod
        A = CORNER[shape]
        d = GRID[shape]
        m = BITS[shape]
        for b in range(beats):
            sync = 0 if b in unsynced else 1
            if rng.random() < idle_rate:
                emit_idle(int(rng.integers(1, 3)), mod, sync=sync)
            data, erase, known, ref = [], [], [], []
            for idx in range(2 * spc):
                lane = idx % spc
                is_known = (b < training) if training else lane in known_lanes
                if is_known:
                    ri, rq = rng.integers(0, 2, 2)
                    ci, cq = (-A if ri else A), (-A if rq else A)
                    ref += [int(ri), int(rq)]
                else:
                    ci = (2 * int(rng.integers(0, 2 ** m)) - (2 ** m - 1)) * d
                    cq = (2 * int(rng.integers(0, 2 ** m)) - (2 ** m - 1)) * d
                    ref += [int(rng.integers(0, 2)), int(rng.integers(0, 2))]
                if squeeze:
                    top = (2 ** m - 1) * d
                    pulls = rng.uniform(0, (1.0 if is_known else squeeze) * d, 2) * (rng.random(2) < 1 / 3)
                    ci -= int(np.sign(ci) * pulls[0]) if abs(ci) == top else 0
                    cq -= int(np.sign(cq) * pulls[1]) if abs(cq) == top else 0
                if burst and b < burst[0]:
                    top = (2 ** m - 1) * d
                    levels = (ci, cq)
                    pulls = rng.uniform(burst[1], burst[2], 2)
                    ci -= int(np.sign(ci) * pulls[0]) if abs(ci) == top else 0
                    cq -= int(np.sign(cq) * pulls[1]) if abs(cq) == top else 0
                    if sent is not None:
                        sent.append((b, idx, is_known, levels))
                if wild:
                    i, q = rng.integers(-512, 512, 2)
                else:
                    i = int(np.clip(np.rint(ci + noise * rng.standard_normal()), -512, 511))
                    q = int(np.clip(np.rint(cq + noise * rng.standard_normal()), -512, 511))
                er = rng.random() < erase_rate
                if dropout is not None and dropout[0] <= b < dropout[1]:
                    i, q = 0, 0
                    er = True
                if known_erase is not None and is_known:
                    rate = known_erase[idx // spc] if isinstance(known_erase, tuple) else known_erase
                    er = er or rng.random() < rate
                if b in quiet:
                    er = True
                data.append((int(i), int(q)))
                erase.append(er)
                known.append(is_known or (not training and rng.random() < extra_known))
            force = int(rng.random() < force_rate)
            acq = int(b == restart_at and not restart_idle)
            emit_beat(mod, force, int(b == 0), data, erase, known, ref, sync, acq)
            if b == restart_at and restart_idle:
                emit_idle(1, mod, restart_first=True, sync=sync)

    sparse_checks = []
    squeezed = []
    mods = [0, 1, 2]
    for mod in mods:
        # the modulation changes with the pipeline empty
        emit_idle(12, mods[mod - 1] if mod else 0)
        emit_idle(4, mod, restart_first=True)
        emit_idle(40, mod)
        # LLRs before the first variance, random coordinates
        frame(mod, 40, 0, wild=True)
        # settle on a realistic variance, then random scales
        for noise in [25.0, 40.0, 12.0, 70.0, 4.0, 0.3, 150.0]:
            frame(mod, 80, noise)
        # compressed outer points at a low noise, the second frame with the reach of the first
        frame(mod, 80, 4.0, squeeze=2.5, extra_known=0.0)
        first = beats[0]
        frame(mod, 80, 4.0, squeeze=2.5, extra_known=0.0)
        squeezed.append((mod, first, beats[0]))
        # wild coordinates, full range
        frame(mod, 80, 30.0, wild=True)
        frame(mod, 80, 30.0)
        # too few counted known symbols, previous values kept
        frame(mod, 80, 30.0, known_lanes=(1,), known_erase=0.5, extra_known=0.0)
        sparse = list(counted[0])
        frame(mod, 80, 30.0)
        if max(sparse) >= MIN_COUNT:
            raise SystemExit(f"stimulus: sparse frame counted {sparse} known symbols")
        sparse_checks.append(beats[0])
    # dropout: a 64QAM frame with 10 zeroed and erased beats, then a clean one
    emit_idle(12, 2)
    emit_idle(4, 2, restart_first=True)
    emit_idle(40, 2)
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    before_beat = beats[0]
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0, dropout=(30, 40))
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    after_beat = beats[0]
    emit_idle(20, 2)
    # A clipping burst over a training word and the payload behind it, at 3 dB above the BER target
    # of 64QAM, after clean frames that leave a reach of about the noise maximum
    emit_idle(4, 2, restart_first=True)
    emit_idle(40, 2)
    word = -(-96 // spc)
    trained = dict(erase_rate=0.02, force_rate=0.0, training=word)
    for _ in range(3):
        frame(2, 80, 10.9, **trained)
    burst_sent = []
    burst_first = beats[0]
    frame(2, 80, 10.9, **trained, burst=(word + 200 // spc + 1, 90, 130), sent=burst_sent)
    frame(2, 80, 10.9, **trained)
    # A restart while the last result taken had enough symbols. The frame after it has its apply
    # beat before any new result, so it keeps the initial scale and leaves erased.
    emit_idle(4, 2, restart_first=True)
    emit_idle(40, 2)
    clean = dict(erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    # expected scale erasure per frame: (first beat, frame beats, X from, X until, Y from, Y until),
    # every symbol of the polarization released from beat "from" of the frame to "until" and erased
    # elsewhere
    rule = []

    def checked_frame(x_span, y_span, **kwargs):
        rule.append((beats[0], 80) + x_span + y_span)
        frame(2, 80, 15.0, **clean, **kwargs)

    checked_frame((80, 80), (80, 80))
    checked_frame((32, 80), (32, 80))
    # sync lost in the middle of a frame with a measured scale in hand
    checked_frame((0, 40), (0, 40), unsynced=range(40, 46))
    # closes the sums that saw the loss, whose result is taken but does not release
    checked_frame((80, 80), (80, 80), known_erase=(0.0, 0.95))
    # X is measured, Y had too few counted symbols and waits a frame
    checked_frame((32, 80), (80, 80))
    checked_frame((0, 80), (32, 80))
    # sync lost between a frame start and its apply beat
    checked_frame((0, 5), (0, 5), unsynced=(5, 6))
    checked_frame((80, 80), (80, 80))
    checked_frame((32, 80), (32, 80))
    # sync lost before the new sums have counted a symbol, so they stay clean
    checked_frame((80, 80), (80, 80), unsynced=(1,), quiet=(0, 1, 2))
    checked_frame((32, 80), (32, 80))

    # Restarts with unerased beats in flight: at every position of the pipeline after an apply beat
    # and after a frame start, on a beat or in an idle clock. Beats presented in the restart clock
    # and the seven clocks before it leave erased, and the monitors of an apply beat that leaves
    # after the restart carry the restart values. A beat presented in the restart clock is no apply
    # beat. The frame after each restart closes clean sums of its own beats and releases from its
    # apply beat.
    in_flight = 7
    flight_mons = []
    steady = dict(**clean, idle_rate=0.0)

    def restart_frame(x_span, restart_at, idle=False):
        rule.append((beats[0], 80) + x_span + x_span)
        frame(2, 80, 15.0, **steady, restart_at=restart_at, restart_idle=idle)

    def released_frame(until=80, since=CLOSE):
        rule.append((beats[0], 80, since, until, since, until))
        frame(2, 80, 15.0, **steady)

    for k in range(in_flight + 3):
        released_frame(since=0 if k == 0 else CLOSE)
        first = beats[0]
        restart_frame((0, CLOSE + k - in_flight), CLOSE + k)
        if k <= in_flight:
            flight_mons.append((first + CLOSE, int(k > 0)))
    for k in (1, 2, 3):
        released_frame()
        first = beats[0]
        restart_frame((0, CLOSE + k + 1 - in_flight), CLOSE + k, idle=True)
        flight_mons.append((first + CLOSE, 1))
    for k in range(in_flight + 3):
        released_frame(80 - max(0, in_flight - k))
        restart_frame((0, max(0, k - in_flight)), k)
    released_frame()
    emit_idle(20, 2)

    os.makedirs(args.out, exist_ok=True)
    expect = model_beats(spc, lines, args.qam64 != 0, args.out)
    if len(expect) != beats[0]:
        raise SystemExit(f"FAIL dmp: the reference model gave {len(expect)} beats for {beats[0]}")

    # The checks of the model below name their failure and let the vectors be written, so that
    # the design is still compared with the model.
    failed = []

    def fail(check, text):
        print(f"FAIL dmp.{check}: {text}")
        failed.append(check)

    # scale erasure against the rule of the DMP chapter
    wrong_erasure = []
    for first, count, x_from, x_until, y_from, y_until in rule:
        for pol, (lo, hi) in enumerate(((x_from, x_until), (y_from, y_until))):
            for n in range(count):
                erased = (expect[first + n][1] >> (1 + pol * spc)) & ((1 << spc) - 1)
                want = 0 if lo <= n < hi else (1 << spc) - 1
                if erased != want:
                    wrong_erasure.append((first, n, pol, erased, want))
    if wrong_erasure:
        first, n, pol, erased, want = wrong_erasure[0]
        fail("scale_rule", f"the model erases {erased:x} in beat {n} of polarization {'XY'[pol]} of the frame "
             f"at beat {first}, the scale rule gives {want:x} ({len(wrong_erasure)} beats differ)")
    else:
        print(f"scale erasure of {len(rule)} frames after a restart and losses of sync as the rule gives")

    # an apply beat in flight at a restart takes nothing
    wrong_flight = [beat for beat, mon in flight_mons
                    if expect[beat][2] != mon or (mon and expect[beat][3:] != (1024 | (1024 << 16), 0))]
    if wrong_flight:
        fail("flight_apply", f"apply beat {wrong_flight[0]} in flight at a restart leaves with "
             f"{expect[wrong_flight[0]][2:]} in the model, not the restart values")
    else:
        print(f"{len(flight_mons)} apply beats in flight at a restart leave with the restart values")

    # every sparse frame keeps the monitors of the frame before
    for end in sparse_checks:
        mons = [e for e in expect[:end] if e[2]]
        if mons[-1][3:] != mons[-2][3:]:
            fail("sparse_kept", f"sparse frame ending at beat {end} changed the monitors in the model")

    # The compressed frames must show the cap. Without it the magnitudes of the bits other than
    # the sign spread evenly below 15, so LLR_CAP must stand far above its neighbours.
    for mod, lo, hi in squeezed:
        shape = 1 if (mod == 2 and not args.qam64) else mod
        m = BITS[shape]
        if m == 1:
            continue
        counts = [0] * 16
        for tdata, tuser, _, _, _ in expect[lo + CLOSE:hi]:
            for idx in range(2 * spc):
                if (tuser >> (1 + idx)) & 1:
                    continue
                for slot in [s for s in range(2 * m) if s % m]:
                    value = (tdata >> (idx * 30 + 5 * slot)) & 0x1F
                    value -= 32 if value >= 16 else 0
                    counts[abs(value)] += 1
        capped, near, full = counts[LLR_CAP], max(counts[LLR_CAP - 1], counts[LLR_CAP + 1]), counts[15]
        print(f"compressed frame, modulation {mod}: {capped} LLRs at +-{LLR_CAP}, at most {near} at a "
              f"neighbouring magnitude and {full} at +-15 on the bits other than the sign")
        if capped <= 4 * near or full == 0:
            fail("compressed_cap", f"the compressed frame of modulation {mod} does not show the cap")

    # The burst must leave no wrong bit above the cap. Bits at the cap with the wrong sign show that
    # the burst was deep enough to need it.
    shape = 2 if args.qam64 else 1
    m, d = BITS[shape], GRID[shape]
    wrong_capped = wrong_full = payload_bits = 0
    wrong_beats = set()
    for beat, idx, is_known, levels in burst_sent:
        tdata, tuser = expect[burst_first + beat][0], expect[burst_first + beat][1]
        if is_known or (tuser >> (1 + idx)) & 1:
            continue
        for dim, level in enumerate(levels):
            index = (level // d + 2 ** m - 1) // 2
            label = format(index ^ (index >> 1), f"0{m}b")
            for bit in range(m):
                value = (tdata >> (idx * 30 + 5 * (dim * m + bit))) & 0x1F
                value -= 32 if value >= 16 else 0
                payload_bits += 1
                if (value > 0) != (label[bit] == "0"):
                    wrong_capped += int(abs(value) == LLR_CAP)
                    wrong_full += int(abs(value) > LLR_CAP)
                    if abs(value) > LLR_CAP:
                        wrong_beats.add(beat)
    print(f"clipping burst over a training word: {payload_bits} payload bits, {wrong_capped} wrong at "
          f"+-{LLR_CAP}, {wrong_full} wrong above it")
    if wrong_full or not wrong_capped:
        where = f", in frame beats {sorted(wrong_beats)} behind a training word of {word}" if wrong_beats else ""
        fail("burst_cap", f"the burst over the training word leaves {wrong_full} wrong bits above the cap "
             f"and {wrong_capped} at it{where}")

    # dropout, against the float definition of the variance
    before = expect[before_beat - 1][3] & 0xFFFF
    after = expect[after_beat - 1][3] & 0xFFFF
    ratio = after / before
    print(f"dropout: noise_var before {before}, after {after}, ratio {ratio:.3f}")
    if not 0.8 < ratio < 1.25:
        fail("dropout_ratio", f"dropout changed the variance by a factor of {ratio:.3f}")
    expected_var = 15.0 ** 2
    if not 0.85 * expected_var < after < 1.15 * expected_var:
        fail("dropout_variance", f"variance {after} far from {expected_var}")
    with open(os.path.join(args.out, "dmp_stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "dmp_expect.txt"), "w") as handle:
        for tdata, tuser, mon, var, pw in expect:
            handle.write("%x %x %d %x %x\n" % (tdata, tuser, int(mon), var, pw))
    print(f"dmp vectors from the reference model: {len(stim)} clocks, {len(expect)} beats, "
          f"{sum(1 for e in expect if e[2])} monitor updates")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
