#!/usr/bin/env python3
"""Synthetic bins of the ted test, with the expected outputs of the reference model in closed loop."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

BIN_W = 12
ST_SIGNAL = 1
ST_CD_SCAN = 2
ST_TIMING = 3
ST_EQ_CMA = 4
ST_FO_COARSE = 5
ST_FRAME = 7
ST_EQ_DD = 8
ST_LOCKED = 9
LOCK_COUNT = 64
# clocks after the last beat, so the last tone metric comes out
TAIL = 60


def model_line(spc, nfft, item):
    bins = item["bins"]
    if bins is None:
        values = "0 0 " * (2 * nfft)
    else:
        values = " ".join(f"{int(bins[pol, k, 0])} {int(bins[pol, k, 1])}" for pol in range(2) for k in range(nfft))
    return (f"{item['restart']} {item['valid']} {item['bank']} {item['offset']} {item['state']} {item['thr']} {values} "
            f"{item.get('overflow', 0)}")


def model_out(fields):
    values = [int(v) for v in fields]
    return dict(tim=(values[1], values[2] & 0xFFFF) if values[0] else None,
                tone=(values[4], values[5]) if values[3] else None, lock=values[6], loss=values[7])


def run_loop(spc, nfft, clocks, sequencer):
    """Outputs of every clock from the C++ model, the state of each clock set from the outputs so far."""
    model = refmodel.Coprocess("ted", spc, 0, [f"nfft={nfft}", "restart"])
    out = []
    tail = dict(valid=0, bins=None, offset=0, bank=0, restart=0, thr=clocks[-1]["thr"])
    for clock in range(len(clocks) + TAIL):
        if clock < len(clocks):
            clocks[clock]["state"] = sequencer(clock, out)
            item = clocks[clock]
        else:
            item = dict(tail, state=clocks[-1]["state"])
        out.append(model_out(model.step(model_line(spc, nfft, item))))
    model.close()
    return out


def tone_metrics(spc, nfft, bins, work):
    """Tone metric of every beat from the C++ model, with the loop held."""
    lines = [model_line(spc, nfft, dict(valid=1, bins=part, offset=0, bank=0, restart=0, state=ST_CD_SCAN, thr=0))
             for part in bins]
    lines += [model_line(spc, nfft, dict(valid=0, bins=None, offset=0, bank=0, restart=0, state=ST_CD_SCAN, thr=0))] * TAIL
    rows = refmodel.run("ted", spc, 0, lines, [f"nfft={nfft}", "restart"], work)
    return [int(row[4]) for row in rows if row[3] == "1"][:len(bins)]


def godard_matrix(part, nfft):
    """Float 2x2 Godard products at the band edges, offset 0."""
    spec = part[..., 0] + 1j * part[..., 1]
    width = max(2, nfft // 32)
    low = (nfft // 4 + np.arange(-width, width + 1)) % nfft
    high = (low + nfft // 2) % nfft
    return np.array([[np.sum(spec[a, low] * np.conj(spec[b, high])) for b in range(2)] for a in range(2)])


def rrc(t, beta=0.2):
    """Root-raised-cosine pulse, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    small = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(small | edge)
    out[small] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) +
                                     (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / \
        (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def make_signal(rng, samples, ppm, tau, dgd, angle):
    """Two polarizations sampled by an ADC ppm fast, DGD in symbols between the principal states."""
    symbols = samples // 2 + 64
    data = (rng.integers(0, 2, (2, symbols)) * 2 - 1) + 1j * (rng.integers(0, 2, (2, symbols)) * 2 - 1)
    times = np.arange(samples) / (2.0 * (1 + ppm * 1e-6)) + tau / 2.0 + 32
    rot = np.array([[math.cos(angle), -math.sin(angle)], [math.sin(angle), math.cos(angle)]])
    launched = rot @ data
    out = np.zeros((2, samples), dtype=complex)
    span = 16
    for state, delay in ((0, dgd / 2), (1, -dgd / 2)):
        base = np.floor(times - delay).astype(int)
        for offset in range(-span, span + 1):
            index = base + offset
            out[state] += launched[state, index] * rrc(times - delay - index)
    received = rot.T @ out
    received *= 64 / np.sqrt(np.mean(np.abs(received) ** 2) / 2)
    return received


def make_bins(spc, nfft, received, beats):
    lanes = 2 * spc
    # the CDC's bin scale, 2^-floor(log2(N)/2) of the DFT in input LSBs
    scale = 2.0 ** -(int(math.log2(nfft)) // 2)
    bins = []
    for beat in range(beats):
        end = (beat + 1) * lanes + nfft
        frame = received[:, end - nfft:end]
        quantized = np.clip(np.round(frame.real), -512, 511) + 1j * np.clip(np.round(frame.imag), -512, 511)
        spectrum = np.fft.fft(quantized, axis=1) * scale
        part = np.stack([np.clip(np.round(spectrum.real), -2048, 2047),
                         np.clip(np.round(spectrum.imag), -2048, 2047)], axis=-1).astype(np.int64)
        bins.append(part)
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--beats", type=int, default=None, help="4,000 at P=4, 3,000 at P=8, else 6,000, plus 2^A")
    parser.add_argument("--ppm", type=float, default=500.0)
    parser.add_argument("--tau", type=float, default=0.3)
    parser.add_argument("--dgd", type=float, default=0.0)
    parser.add_argument("--angle", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lanes = 2 * args.spc
    # At P=64 the step takes about 1,300 beats to pull in from 0, and the restart halfway starts it again.
    if args.beats is None:
        args.beats = {4: 4000, 8: 3000}.get(args.spc, 6000) + (1 << (13 - int(math.log2(lanes))))
    received = make_signal(rng, (args.beats + 2) * lanes + args.nfft, args.ppm, args.tau, args.dgd, args.angle)
    bins = make_bins(args.spc, args.nfft, received, args.beats)
    # Two stretches of noise in TIMING, each ended by a timeout, come first. They are long enough for the
    # loop's mean (2^A errors plus the overflow of the first and the latency), and a loop on noise does not
    # hold the phase, so the attempts after them start from the fixed steps 2,097 and 1,049.
    dark = (1 << (13 - int(math.log2(lanes)))) + 200
    noise = rng.standard_normal((2, (2 * dark + 2) * lanes + args.nfft, 2)) @ np.array([1, 1j])
    noise *= 64 / np.sqrt(np.mean(np.abs(noise) ** 2) / 2)
    bins = make_bins(args.spc, args.nfft, noise, 2 * dark) + bins

    # plain X+Y sum against the determinant, coherently over 200 beats of a clean clock
    still = make_bins(args.spc, args.nfft, make_signal(np.random.default_rng(args.seed + 1),
                                                       202 * lanes + args.nfft, 0.0, args.tau, args.dgd,
                                                       args.angle), 200)
    plain = 0j
    det = 0j
    for part in still:
        (xx, xy), (yx, yy) = godard_matrix(part, args.nfft)
        plain += xx + yy
        det += xx * yy - xy * yx
    ratio = abs(plain) / math.sqrt(abs(det) * len(still))
    os.makedirs(args.out, exist_ok=True)
    tones = tone_metrics(args.spc, args.nfft, bins[:200], args.out)
    # a quarter of the median, as TONE_THR's reset value is of a clean metric
    thr = int(np.median(tones) * 0.25)

    # stimulus: TIMING after 100 beats, one restart later
    clocks = []
    start = 100
    beat_clock = []
    for beat, part in enumerate(bins):
        state = ST_TIMING if beat >= start else ST_CD_SCAN
        # spectral offsets, beyond the clamp too, before the loop runs
        offset = int(rng.integers(-12000, 12001)) if beat < start else 0
        beat_clock.append(len(clocks))
        clocks.append(dict(valid=1, bins=part, offset=offset, bank=beat & 1, state=state, restart=0, thr=thr))
        if beat % 7 == 3:
            clocks.append(dict(valid=0, bins=None, offset=0, bank=0, state=state, restart=0, thr=thr))
    signal_from = beat_clock[2 * dark]
    restart_at = signal_from + (len(clocks) - signal_from) // 2
    clocks[restart_at]["restart"] = 1

    # From TIMING on the state follows tim_lock two clocks late, as the sequencer would. The first lock
    # leads to EQ_CMA and a fall-back, the second to a walk up to LOCKED and a fall-back, the third to EQ_CMA.
    # The restart keeps the state for its own clock and then goes through SIGNAL. A walk that it cuts short,
    # or whose lock it cuts short after the fall-back, is started again at the next lock.
    # Gearbox overflows: one before TIMING, one in the first pull-in, and one two clocks before the walk
    # falls back from LOCKED, so that the fall-back is the sequencer's answer to it.
    # A timeout to SIGNAL at the end of each noise stretch moves to the next fixed step, and two short
    # ones before the first lock try the same step again.
    timing_from = next(c for c, item in enumerate(clocks) if item["state"] == ST_TIMING)
    timeouts = [range(beat_clock[dark] - timing_from, beat_clock[dark] - timing_from + 10),
                range(signal_from - timing_from, signal_from - timing_from + 10),
                range(signal_from - timing_from + 70, signal_from - timing_from + 80),
                range(signal_from - timing_from + 150, signal_from - timing_from + 160)]
    clocks[timing_from - 20]["overflow"] = 1
    clocks[timing_from + 60]["overflow"] = 1
    walk = [ST_EQ_CMA, ST_FO_COARSE, ST_FRAME, ST_EQ_DD, ST_LOCKED]
    # The third lock starts with a LOS-like stretch of SIGNAL, which ends an attempt soon after the
    # overflow in LOCKED, and a second one after 2^A beats of EQ_CMA ends an attempt whose loop has held
    # the phase, so the attempt after it starts from the loop's mean step.
    held_run = [ST_EQ_CMA] * ((1 << (13 - int(math.log2(lanes)))) * 8 // 7 + 200)
    stages = [[ST_EQ_CMA] * 200, [code for code in walk for _ in range(40)],
              [ST_SIGNAL] * 10 + [ST_TIMING] * 40 + held_run + [ST_SIGNAL] * 10 + [ST_TIMING] * 40 +
              [ST_EQ_CMA] * len(clocks)]
    plan = dict(stage=0, walking=False, relocking=False, queue=[], dwell=0, state=ST_CD_SCAN)

    def next_state(clock, out):
        if clock < timing_from:
            return ST_CD_SCAN
        if any(clock - timing_from in span for span in timeouts):
            return ST_SIGNAL
        if clock < signal_from:
            return ST_TIMING
        if clocks[clock]["restart"]:
            if plan["relocking"]:
                plan["stage"] -= 1
            plan.update(walking=False, relocking=False, queue=[ST_SIGNAL] * 10, dwell=0)
            return plan["state"]
        if plan["queue"]:
            state = plan["queue"].pop(0)
            if plan["walking"] and plan["stage"] == 1 and len(plan["queue"]) == 1:
                clocks[clock]["overflow"] = 1
            if plan["walking"] and not plan["queue"]:
                plan.update(stage=plan["stage"] + 1, walking=False, relocking=True)
            return state
        plan["dwell"] += 1
        if plan["dwell"] >= 5 and out[clock - 2]["lock"]:
            plan.update(dwell=0, walking=True, relocking=False, queue=list(stages[min(plan["stage"], 2)]))
            return plan["queue"].pop(0)
        return ST_TIMING

    def sequencer(clock, out):
        plan["state"] = next_state(clock, out)
        return plan["state"]

    out = run_loop(args.spc, args.nfft, clocks, sequencer)

    # lock quality from the model's own words
    words = [o["tim"] for o in out if o["tim"] is not None]
    steps = np.array([w[1] - 65536 if w[1] >= 32768 else w[1] for w in words[-600:]])
    expected_step = args.ppm * 1e-6 * (1 << 21)
    mean_step = float(np.mean(steps))
    position = []
    for index, (mu, step) in enumerate(words):
        position.append(index * lanes + mu / 32768.0)
    residual = []
    for index in range(len(words) - 600, len(words)):
        sample_time = position[index]
        symbol_phase = (sample_time / (2 * (1 + args.ppm * 1e-6)) * 2) % 1.0
        residual.append(symbol_phase)
    residual = np.unwrap(np.array(residual) * 2 * np.pi) / (2 * np.pi)
    jitter = float(np.std(residual))
    locked = out[-1]["lock"]
    lost = sum(o["loss"] for o in out)

    # start steps: the step of the words of held beats, one entry per stretch in which the loop is held
    starts = []
    previous = False
    for clock, item in enumerate(clocks):
        if not item["valid"]:
            continue
        holding = item["state"] < ST_TIMING or item["restart"]
        if holding and not previous and clock + 2 < len(out) and out[clock + 2]["tim"] is not None:
            step = out[clock + 2]["tim"][1]
            starts.append(step - 65536 if step >= 32768 else step)
        previous = holding
    estimated = starts[-1]

    # every fall-back drops the lock and earns it again over 64 metrics
    states = [item["state"] for item in clocks]
    changes = [c for c in range(1, len(states)) if states[c] != states[c - 1]]
    fallbacks = 0
    held = 0
    requalified = 0
    for c in changes:
        if states[c] != ST_TIMING or states[c - 1] < ST_EQ_CMA:
            continue
        following = [n for n in changes if n > c] + [len(states)]
        relock = next((n for n in range(c + 1, following[0]) if out[n]["lock"]), None)
        if relock is None and c < restart_at < following[0]:
            print(f"fall-back at clock {c}: lock again cut short by the restart")
            continue
        fallbacks += 1
        held += out[c]["lock"]
        metrics = sum(1 for n in range(c + 1, relock) if out[n]["tone"] is not None) if relock else 0
        print(f"fall-back at clock {c}: lock {out[c]['lock']} then {out[c + 1]['lock']}, "
              f"lock again at clock {relock} after {metrics} metrics")
        if not out[c + 1]["lock"] and relock is not None and metrics >= LOCK_COUNT:
            requalified += 1
    print(f"reference model N={args.nfft} dgd={args.dgd}: tone threshold {thr}, plain/determinant ratio {ratio:.3f}, "
          f"mean step {mean_step:.1f} for {expected_step:.1f}, phase jitter {jitter:.4f} samples, "
          f"lock {locked}, loss pulses {lost}, fall-backs {fallbacks} ({held} locked, {requalified} locked again), "
          f"start steps {' '.join(map(str, starts))}")
    ok = locked == 1 and held >= 2 and requalified == fallbacks
    # Noise moves on to the fixed steps and short attempts keep theirs. The last start is the mean step of a
    # loop that held the phase while it pulled in from the restart's 0, so it lies between 0 and the channel's.
    ok = ok and starts[:5] == [0, 2097, 1049, 1049, 1049]
    ok = ok and estimated not in (0, 2097, 1049) and 0 < estimated < 1.05 * expected_step
    ok = ok and abs(mean_step - expected_step) < 0.1 * expected_step and jitter < 0.15
    if args.dgd == 0.5:
        ok = ok and ratio < 0.5
    with open(os.path.join(args.out, "model.txt"), "w") as handle:
        handle.write("MODEL_OK\n" if ok else "MODEL_BAD\n")

    nclk = len(out)
    bin_w = 2 * args.nfft * 2 * BIN_W
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for clock in range(nclk):
            item = clocks[clock] if clock < len(clocks) else dict(valid=0, bins=None, offset=0, bank=0,
                                                                  state=clocks[-1]["state"], restart=0)
            if item["bins"] is None:
                item = dict(item, offset=0)
            data = 0
            if item["bins"] is not None:
                for pol in range(2):
                    for k in range(args.nfft):
                        re, im = (int(v) & 0xFFF for v in item["bins"][pol, k])
                        data |= (re | (im << 12)) << (24 * (pol * args.nfft + k))
            ctl = item["valid"] | (item["bank"] << 1) | (item["restart"] << 2) | (item["state"] << 3) | \
                (item.get("overflow", 0) << 7)
            word = data | (((item["offset"] & 0xFFFF) | (thr << 16) | (ctl << 32)) << bin_w)
            handle.write(f"{word:x}\n")
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for o in out:
            tim = o["tim"]
            tone = o["tone"]
            word = 0
            if tim is not None:
                word |= 1 | (tim[0] << 1) | (tim[1] << 17)
            if tone is not None:
                word |= (1 << 33) | (tone[0] << 34) | (tone[1] << 50)
            word |= (o["lock"] << 51) | (o["loss"] << 52)
            handle.write(f"{word:x}\n")
    with open(os.path.join(args.out, "stim.cfg"), "w") as handle:
        handle.write(f"{nclk}\n")


if __name__ == "__main__":
    main()
