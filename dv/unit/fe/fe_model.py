#!/usr/bin/env python3
"""Clock-stepped model of the front-end chapter, with the stimulus of the fe test."""
import argparse
import math
import os

import numpy as np

SETTLE = 96
DEBOUNCE = 16
GAIN_INIT = 4096
C2_INIT = 16384
CNT_MAX = (1 << 32) - 1


def rnd_sat(value, shift, width):
    rounded = (value + (1 << (shift - 1))) >> shift
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, rounded))


def clamp(value, low, high):
    return max(low, min(high, value))


def simulate(spc, clocks):
    """clocks: list of dicts (valid, codes [4][2P], skew [4], level, clear [4], restart).
    Returns per clock the visible outputs."""
    lanes = 2 * spc
    l2 = int(math.log2(lanes))
    hist_beats = -(-16 // lanes)
    join = max(10, l2 + 6)
    burst = spc // 4
    total = len(clocks) + join + 40
    idle = dict(valid=0, codes=None, skew=clocks[-1]["skew"], level=clocks[-1]["level"], clear=[0] * 4,
                restart=0)
    clocks = clocks + [idle] * (total - len(clocks))

    st = dict(dc=[0] * 4, gain=[GAIN_INIT] * 4, c1=[0, 0], c2=[C2_INIT] * 2, clip=[0] * 4, meter=0, hold=0,
              los=1, debounce=0, settled=0, settle=0, fill=0, held=None, sus_hist=[0] * (hist_beats + 1))
    history = [[0] * 16 for _ in range(4)]
    actions = {}
    out = [dict(valid=0, data=None, suspect=0, los=1, settled=0, clip=[0] * 4) for _ in range(total + 1)]

    def at(clock, fn):
        actions.setdefault(clock, []).append(fn)

    for clock in range(total):
        item = clocks[clock]
        nxt = {}
        # beat presented at clock-1 is in stage 1 now
        if clock >= 1 and clocks[clock - 1]["valid"]:
            t = clock - 1
            codes = clocks[t]["codes"]
            gated = st["fill"] >= hist_beats and not item["restart"]
            if item["restart"]:
                nxt["fill"] = 0
            elif st["fill"] < hist_beats:
                nxt["fill"] = st["fill"] + 1
            x = []
            for trib in range(4):
                window = history[trib] + list(codes[trib])
                skew = clamp(item["skew"][trib], -8, 8)
                x.append([window[lane + 8 + skew] for lane in range(lanes)])
                history[trib] = window[-16:]
            clipped = [sum(1 for v in codes[trib] if v in (-128, 127)) for trib in range(4)]
            power = min(65535, sum(v * v for trib in range(4) for v in codes[trib]) >> l2)
            beat = dict(t=t, x=x, gated=gated, clipped=clipped, power=power, index=st.setdefault("count", 0))
            st["count"] += 1
            schedule(beat, at, st, spc, l2, join, burst)
        elif item["restart"]:
            nxt["fill"] = 0

        pending = actions.pop(clock, [])
        for fn in pending:
            fn(clock, st, nxt, item)

        # registers without a beat this clock
        if item["restart"]:
            nxt["dc"] = [0] * 4
            nxt["gain"] = [GAIN_INIT] * 4
            nxt["c1"] = [0, 0]
            nxt["c2"] = [C2_INIT] * 2
            nxt["hold"] = SETTLE
        clip = nxt.get("clip", list(st["clip"]))
        if "clip" not in nxt:
            clip = [0 if item["clear"][i] else st["clip"][i] for i in range(4)]
        nxt["clip"] = clip
        los = nxt.get("los", st["los"])
        if item["restart"] or st["los"]:
            nxt["settled"] = 0
            nxt["settle"] = 0
        st.update(nxt)
        out[clock + 1]["los"] = st["los"]
        out[clock + 1]["settled"] = st["settled"]
        out[clock + 1]["clip"] = list(st["clip"])
        if "out" in nxt:
            out[clock + 1].update(nxt["out"])
        del los
    return out[:total]


def schedule(beat, at, st, spc, l2, join, burst):
    lanes = 2 * spc
    t = beat["t"]
    tribs = range(4)

    # data path: stage k is visible at t+k, computed in clock t+k-1
    def stage3(clock, st, nxt, item):
        beat["d"] = [[(v << 4) - (st["dc"][i] >> 8) for v in beat["x"][i]] for i in tribs]
    at(t + 2, stage3)

    def stage5(clock, st, nxt, item):
        beat["z"] = [[rnd_sat(d * st["gain"][i], 16, 10) for d in beat["d"][i]] for i in tribs]
    at(t + 3, stage5)

    def stage7(clock, st, nxt, item):
        beat["v"] = []
        for pol in range(2):
            zi, zq = beat["z"][2 * pol], beat["z"][2 * pol + 1]
            beat["v"].append([rnd_sat((q << 14) - st["c1"][pol] * i, 14, 12) for i, q in zip(zi, zq)])
    at(t + 5, stage7)

    def stage10(clock, st, nxt, item):
        beat["out"] = []
        for pol in range(2):
            zi = beat["z"][2 * pol]
            q = [rnd_sat(st["c2"][pol] * v, 14, 10) for v in beat["v"][pol]]
            beat["out"].append((zi, q))
    at(t + 8, stage10)

    # loops
    def dc_update(clock, st, nxt, item):
        if beat["gated"] and not item["restart"]:
            new = list(nxt.get("dc", st["dc"]))
            for i in tribs:
                mean = sum(beat["x"][i]) << (12 - l2)
                new[i] = st["dc"][i] - (st["dc"][i] >> 4) + (mean >> 4)
            nxt["dc"] = new
    at(t + 2 + l2, dc_update)

    def gain_update(clock, st, nxt, item):
        if beat["gated"] and not item["restart"]:
            new = list(nxt.get("gain", st["gain"]))
            for i in tribs:
                total = sum(z * z for z in beat["z"][i])
                new[i] = clamp(st["gain"][i] + 128 - (total >> (l2 + 5)), 0, 32767)
            nxt["gain"] = new
    at(t + 6 + l2, gain_update)

    def gs_update(clock, st, nxt, item):
        if beat["gated"] and not item["restart"]:
            c1 = list(st["c1"])
            c2 = list(st["c2"])
            for pol in range(2):
                zi, q = beat["out"][pol]
                iq = sum(a * b for a, b in zip(zi, q))
                qq = sum(b * b for b in q)
                c1[pol] = clamp(st["c1"][pol] + (iq >> (l2 + 3)), -32767, 32767)
                c2[pol] = clamp(st["c2"][pol] + 256 - (qq >> (l2 + 4)), 0, 32767)
            nxt["c1"] = c1
            nxt["c2"] = c2
    at(t + 11 + l2, gs_update)

    # clip counters
    def clip_update(clock, st, nxt, item):
        nxt["clip"] = [beat["clipped"][i] if item["clear"][i] else min(CNT_MAX, st["clip"][i] + beat["clipped"][i])
                       for i in tribs]
        if any(item["clear"]):
            print(f"clear at clock {clock} meets increments {beat['clipped']}")
    at(t + 2 + l2, clip_update)

    # events, meter, hold, suspect
    def event(clock, st, nxt, item):
        pw = beat["power"]
        beat["event"] = (4 * pw < st["meter"]) or (pw < item["level"]) or (sum(beat["clipped"]) > burst)
    at(t + l2 + 4, event)

    def meter(clock, st, nxt, item):
        m = st["meter"]
        nxt["meter"] = m - (m >> 3) + (beat["power"] >> 3)
        beat["sus"] = int(beat["event"] or st["hold"] != 0)
        if not item["restart"]:
            if beat["event"]:
                nxt["hold"] = SETTLE
            elif st["hold"]:
                nxt["hold"] = st["hold"] - 1
    at(t + l2 + 5, meter)

    def los(clock, st, nxt, item):
        raw = st["meter"] < item["level"]
        if raw != bool(st["los"]):
            if st["debounce"] == DEBOUNCE - 1:
                nxt["los"] = int(raw)
                nxt["debounce"] = 0
            else:
                nxt["debounce"] = st["debounce"] + 1
        else:
            nxt["debounce"] = 0
        if not (item["restart"] or st["los"]) and not st["settled"]:
            if st["settle"] == SETTLE - 1:
                nxt["settled"] = 1
            nxt["settle"] = st["settle"] + 1
    at(t + l2 + 6, los)

    # join: emit the held beat with the flags around it
    def join_step(clock, st, nxt, item):
        held = st["held"]
        if held is not None:
            nxt["out"] = dict(valid=1, data=held[0], index=held[1],
                              suspect=int(beat["sus"] or any(st["sus_hist"])))
        nxt["sus_hist"] = st["sus_hist"][1:] + [beat["sus"]]
        nxt["held"] = (beat["out"], beat["index"]) if beat["gated"] else None
    at(t + join + 1, join_step)


def pack(spc, data):
    lanes = 2 * spc
    word = 0
    for pol in range(2):
        zi, q = data[pol]
        for lane in range(lanes):
            cpx = (zi[lane] & 0x3FF) | ((q[lane] & 0x3FF) << 10)
            word |= cpx << (20 * (pol * lanes + lane))
    return word


def build_stimulus(spc, rng, drop_lane, drop_beats):
    """A correlated I/Q signal with DC, gain and skew, clipping, a clear collision and a power drop."""
    lanes = 2 * spc
    beats = 1400
    n = beats * lanes
    base = rng.normal(size=(2, n + 64)) + 1j * rng.normal(size=(2, n + 64))
    taps = np.hanning(7)
    smooth = np.array([np.convolve(row, taps, mode="same") for row in base])
    amp = np.array([22.0, 30.0, 26.0, 18.0])
    dc = np.array([6.0, -9.0, 3.0, -4.0])
    skews = [3, -5, 0, 8]
    rho = 0.3
    tribs = []
    for trib in range(4):
        pol = trib // 2
        sig = smooth[pol].real if trib % 2 == 0 else rho * smooth[pol].real + math.sqrt(1 - rho ** 2) * smooth[pol].imag
        delayed = np.roll(sig, skews[trib])
        tribs.append(delayed[:n] * amp[trib] / np.std(sig) + dc[trib])
    tribs = np.array(tribs)
    # a clipping burst, then a power drop that starts at a chosen lane
    tribs[:, 700 * lanes:702 * lanes] *= 8
    start = 1000 * lanes + drop_lane
    tribs[:, start:start + drop_beats * lanes] *= 0.02
    codes = np.clip(np.round(tribs), -128, 127).astype(int)
    clocks = []
    for beat in range(beats):
        if beat % 11 == 5:
            clocks.append(dict(valid=0, codes=None, skew=skews, level=300, clear=[0] * 4, restart=0))
        clocks.append(dict(valid=1, codes=[[int(v) for v in codes[trib, beat * lanes:(beat + 1) * lanes]] for trib in range(4)],
                           skew=skews, level=300, clear=[0] * 4, restart=0))
    # clears: one alone, one colliding with an increment inside the burst
    clocks[40]["clear"] = [1, 0, 0, 0]
    seen = 0
    for index, item in enumerate(clocks):
        seen += item["valid"]
        if seen == 701:
            collide = index + 2 + int(math.log2(lanes))
            break
    clocks[collide]["clear"] = [0, 1, 1, 0]
    clocks[300]["restart"] = 1
    return clocks, skews


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--drop-lane", type=int, default=0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    drop_beats = 60
    clocks, skews = build_stimulus(args.spc, rng, args.drop_lane, drop_beats)
    out = simulate(args.spc, clocks)
    lanes = 2 * args.spc
    os.makedirs(args.out, exist_ok=True)
    adc_w = 4 * lanes * 8
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for index in range(len(out)):
            item = clocks[index] if index < len(clocks) else clocks[-1] | dict(valid=0, codes=None, restart=0,
                                                                                 clear=[0] * 4)
            word = 0
            if item["codes"] is not None:
                for trib in range(4):
                    for lane, v in enumerate(item["codes"][trib]):
                        word |= (v & 0xFF) << (8 * (trib * lanes + lane))
            skew = 0
            for trib in range(4):
                skew |= (item["skew"][trib] & 0x1F) << (5 * trib)
            clear = sum(bit << i for i, bit in enumerate(item["clear"]))
            ctl = skew | (item["level"] << 20) | (clear << 36) | (item["valid"] << 40) | (item["restart"] << 41)
            handle.write(f"{word | (ctl << adc_w):x}\n")
    data_w = 2 * lanes * 20
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for o in out:
            word = pack(args.spc, o["data"]) if o["valid"] else 0
            ctl = o["valid"] | (o["suspect"] << 1) | (o["los"] << 2) | (o["settled"] << 3)
            for i in range(4):
                word |= o["clip"][i] << (data_w + 4 + 32 * i)
            handle.write(f"{word | (ctl << data_w):x}\n")
    with open(os.path.join(args.out, "stim.cfg"), "w") as handle:
        handle.write(f"{len(out)}\n")

    # what the run shows, from the model
    valid = [o for o in out if o["valid"]]
    tail = valid[-100:]
    powers = []
    for o in valid[880:960]:
        for pol in range(2):
            zi, q = o["data"][pol]
            powers.append((np.mean(np.square(zi)), np.mean(np.square(q)), np.mean(np.multiply(zi, q))))
    powers = np.array(powers)
    suspect = [o["suspect"] for o in valid]
    print(f"model SPC={args.spc} drop lane {args.drop_lane}: {len(valid)} output beats, "
          f"settled power I {powers[:, 0].mean():.0f} Q {powers[:, 1].mean():.0f} (target 4096), "
          f"I.Q {powers[:, 2].mean():.0f}, suspect beats {sum(suspect)}, final clips {out[-1]['clip']}, "
          f"los changes {sum(1 for a, b in zip(out, out[1:]) if a['los'] != b['los'])}")
    del tail

    # every beat holding a dropped sample must be suspect
    start = 1000 * lanes + args.drop_lane
    end = start + drop_beats * lanes
    touched = []
    for o in valid:
        first = o["index"] * lanes - 8 + min(skews)
        last = o["index"] * lanes + lanes - 1 - 8 + max(skews)
        if first < end and last >= start:
            touched.append(o["index"])
    missed = [o["index"] for o in valid if o["index"] in touched and not o["suspect"]]
    before = [o["suspect"] for o in valid if o["index"] == min(touched) - 1]
    with open(os.path.join(args.out, "model.txt"), "w") as handle:
        handle.write("MODEL_OK\n" if touched and not missed else f"MODEL_BAD missed {missed}\n")
    print(f"drop touches beats {min(touched)} to {max(touched)}, unflagged {missed}, beat before flagged {before}")


if __name__ == "__main__":
    main()
