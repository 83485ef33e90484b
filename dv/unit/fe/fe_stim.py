#!/usr/bin/env python3
"""Stimulus of the fe test, with its expected outputs from the reference model."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

# idle clocks after the last beat, so the join stage empties
TAIL = 60
HOLD = 96


def drop_beats(spc):
    """Beats in the drop window, which spans at least 32 symbols."""
    return max(1, 32 // spc)


def drop_start(spc):
    """First beat of the power drop, after fe_settled has risen: 96·2^E beats from the restart at clock 200."""
    return 1000 if spc >= 8 else 2000


def reach_back(spc):
    """Beats of skew history behind an output beat."""
    return (16 + 2 * spc - 1) // (2 * spc)


def simulate(spc, clocks, work):
    """Outputs of every clock from the C++ model, with the restart acting at the end of its clock."""
    lanes = 2 * spc
    skews = clocks[0]["skew"]
    lines = [f"cfg {' '.join(str(s) for s in skews)} {clocks[0]['level']}"]
    for item in clocks:
        if item["skew"] != skews or item["level"] != clocks[0]["level"]:
            raise SystemExit("FAIL fe: the model driver takes one skew and LOS level per run")
        clear = sum(bit << i for i, bit in enumerate(item["clear"]))
        codes = item["codes"] or [[0] * lanes] * 4
        lines.append(f"{item['restart']} {item['valid']} {clear} " + " ".join(str(v) for trib in codes for v in trib))
    rows = refmodel.run("fe", spc, 0, lines, ["restart"], work, header=1)
    out = []
    for row in rows:
        values = [int(v) for v in row]
        o = dict(valid=values[0], suspect=values[1], los=values[2], settled=values[3], clip=values[4:8], data=None)
        if o["valid"]:
            smp = values[8:]
            if len(smp) != 4 * lanes:
                raise SystemExit(f"FAIL fe: model beat of {len(smp)} values")
            o["data"] = [(smp[2 * lanes * pol:2 * lanes * (pol + 1):2], smp[2 * lanes * pol + 1:2 * lanes * (pol + 1):2])
                         for pol in range(2)]
        out.append(o)
    return out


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
    beats = drop_start(spc) + 400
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
    start = drop_start(spc) * lanes + drop_lane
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
    # early enough that fe_settled, 96·2^E beats after the restart, rises before the drop
    clocks[200]["restart"] = 1
    return clocks, skews


def vector_stimulus(spc, path, first, count):
    """The ADC clocks of a chan.py vector that carry beats first to first + count - 1, skew 0 and LOS_LEVEL at reset."""
    lanes = 2 * spc
    clocks = []
    beat = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            valid = int(fields[0])
            if beat >= first + count:
                break
            if beat >= first:
                codes = None
                if valid:
                    codes = []
                    for text in fields[1:5]:
                        raw = bytes.fromhex(text)[::-1]
                        codes.append([v - 256 if v > 127 else v for v in raw])
                        if len(raw) != lanes:
                            raise SystemExit(f"FAIL fe: {path} has beats of {len(raw)} samples, not {lanes}")
                clocks.append(dict(valid=valid, codes=codes, skew=[0] * 4, level=64, clear=[0] * 4, restart=0))
            beat += valid
    if beat < first + count:
        raise SystemExit(f"FAIL fe: {path} ends at beat {beat}")
    return clocks


def write_files(spc, clocks, out, directory):
    lanes = 2 * spc
    adc_w = 4 * lanes * 8
    with open(os.path.join(directory, "stim.hex"), "w") as handle:
        for index in range(len(out)):
            item = clocks[index]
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
    with open(os.path.join(directory, "exp.hex"), "w") as handle:
        for o in out:
            word = pack(spc, o["data"]) if o["valid"] else 0
            ctl = o["valid"] | (o["suspect"] << 1) | (o["los"] << 2) | (o["settled"] << 3)
            for i in range(4):
                word |= o["clip"][i] << (data_w + 4 + 32 * i)
            handle.write(f"{word | (ctl << data_w):x}\n")
    with open(os.path.join(directory, "stim.cfg"), "w") as handle:
        handle.write(f"{len(out)}\n")


def run_model(spc, clocks, directory):
    clocks = clocks + [dict(clocks[-1], valid=0, codes=None, restart=0, clear=[0] * 4)] * TAIL
    os.makedirs(directory, exist_ok=True)
    out = simulate(spc, clocks, directory)
    # Every beat after the restart leaves the unit except the last drop window's, which the join
    # holds until later beats arrive, so the beat indices are counted back from the end.
    inputs = [index for index, item in enumerate(clocks) if item["valid"]]
    valid = [o for o in out if o["valid"]]
    for number, o in enumerate(valid):
        o["index"] = len(inputs) - drop_beats(spc) - len(valid) + number
    write_files(spc, clocks, out, directory)
    return clocks, out, valid


def meter_events(spc, beats, level):
    """The FE chapter's events per beat, from a meter that holds every earlier beat."""
    lanes = 2 * spc
    shift = int(math.log2(lanes))
    window = drop_beats(spc)
    recent = [0] * (window - 1)
    meter = 0
    events = []
    for item in beats:
        codes = [v for trib in item["codes"] for v in trib]
        power = min(65535, sum(v * v for v in codes) >> shift)
        clips = sum(1 for v in codes if v in (-128, 127))
        events.append(dict(drop=4 * (power + sum(recent)) < window * meter, low=power < level, burst=clips > lanes))
        meter = meter - (meter >> 3) + (power >> 3)
        recent = (recent + [power])[1:]
    return events


def steady_case(args, clocks, out, valid, events):
    """A steady signal from reset: no event, and no suspect beat once the initial hold has ended."""
    if args.first_beat:
        raise SystemExit("FAIL fe: the steady case starts at reset")
    first_free = HOLD + reach_back(args.spc)
    late = [o["index"] for o in valid if o["index"] >= first_free and o["suspect"]]
    fired = [number for number, event in enumerate(events) if any(event.values())]
    print(f"model SPC={args.spc} {args.vec} beats 0 to {args.beats - 1}: {len(valid)} output beats, "
          f"events at beats {fired[:8]}, suspect output beats from beat {first_free} on {late[:8]} ({len(late)})")
    with open(os.path.join(args.out, "steady.cfg"), "w") as handle:
        handle.write(f"{first_free - reach_back(args.spc)}\n")
    with open(os.path.join(args.out, "model.txt"), "w") as handle:
        if fired or late:
            handle.write(f"MODEL_BAD events at beats {fired[:8]}, suspect output beats {late[:8]}\n")
        else:
            handle.write("MODEL_OK\n")


def vector_case(args):
    """A window of a channel vector, with the end of the hold checked against the chapter's events."""
    clocks = vector_stimulus(args.spc, os.path.join(args.vec, "adc.txt"), args.first_beat, args.beats)
    clocks, out, valid = run_model(args.spc, clocks, args.out)
    beats = [item for item in clocks if item["valid"]]
    events = meter_events(args.spc, beats, beats[0]["level"])
    if args.steady:
        steady_case(args, clocks, out, valid, events)
        return
    first = args.first_beat
    bursts = [first + number for number, event in enumerate(events) if event["burst"]]
    drops = [first + number for number, event in enumerate(events) if event["drop"]]
    last_event = max(first + number for number, event in enumerate(events) if any(event.values()))
    # a beat's flag holds for 96 beats after its event, and an output beat ORs the flags of H beats back to one ahead
    expected_last = last_event + HOLD + reach_back(args.spc)
    flags = {first + o["index"]: o["suspect"] for o in valid}
    model_last = max((number for number, flag in flags.items() if flag), default=-1)
    print(f"model SPC={args.spc} {args.vec} beats {first} to {first + args.beats - 1}: {len(valid)} output beats, "
          f"{sum(flags.values())} suspect, bursts at beats {bursts[:1] + bursts[-1:]}, drops {drops}, "
          f"last suspect output beat {model_last} (events give {expected_last})")
    with open(os.path.join(args.out, "model.txt"), "w") as handle:
        if not bursts or not drops:
            handle.write(f"MODEL_BAD the window holds bursts {bursts} and drops {drops}\n")
        elif expected_last >= max(flags) or model_last != expected_last:
            handle.write(f"MODEL_BAD last suspect output beat {model_last}, the events give {expected_last}\n")
        else:
            handle.write("MODEL_OK\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--drop-lane", type=int, default=0)
    parser.add_argument("--vec", help="chan.py vector directory, replayed instead of the drop stimulus")
    parser.add_argument("--first-beat", type=int, default=0)
    parser.add_argument("--beats", type=int, default=400)
    parser.add_argument("--steady", action="store_true", help="expect no event and no suspect beat after the hold")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.vec:
        vector_case(args)
        return
    rng = np.random.default_rng(args.seed)
    drop_beats = 60
    clocks, skews = build_stimulus(args.spc, rng, args.drop_lane, drop_beats)
    clocks, out, valid = run_model(args.spc, clocks, args.out)
    lanes = 2 * args.spc

    # what the run shows, from the model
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

    # every beat holding a dropped sample must be suspect
    start = drop_start(args.spc) * lanes + args.drop_lane
    end = start + drop_beats * lanes
    touched = []
    for o in valid:
        first = o["index"] * lanes - 8 + min(skews)
        last = o["index"] * lanes + lanes - 1 - 8 + max(skews)
        if first < end and last >= start:
            touched.append(o["index"])
    missed = [o["index"] for o in valid if o["index"] in touched and not o["suspect"]]
    before = [o["suspect"] for o in valid if o["index"] == min(touched) - 1]
    rises = [number for number, (a, b) in enumerate(zip(out, out[1:]), 1) if b["settled"] and not a["settled"]]
    with open(os.path.join(args.out, "model.txt"), "w") as handle:
        if not touched or missed:
            handle.write(f"MODEL_BAD missed {missed}\n")
        elif not rises:
            handle.write("MODEL_BAD fe_settled never rises\n")
        else:
            handle.write("MODEL_OK\n")
    print(f"drop touches beats {min(touched)} to {max(touched)}, unflagged {missed}, beat before flagged {before}, "
          f"fe_settled rises at clocks {rises}")


if __name__ == "__main__":
    main()
