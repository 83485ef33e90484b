#!/usr/bin/env python3
"""Stimulus and checker for the cdc_os test: a dispersed 2-sps 16QAM signal
through the CDC, compared with the ideal compensation."""
import argparse
import os
import sys

import numpy as np

BETA = 0.2
SMP_W = 10
BIN_W = 12
LEVEL = 64.0
# At least as long as the run, so the tracker never sees the same spectrum
# twice. A record that repeats holds the offset tracker at the balance point
# of that one record, which at P=64 lies up to about 17 LSB from the offset.
RECORD = 65536
IDLE_EVERY = 5
# pass limits
ERROR_LIMIT_DB = -20.0
OFFSET_TOL = 64
LOSS_LIMIT_DB = 1.0
# The first two logged clocks of the power-up reset still show the random
# initial state, so the checks skip them.
POWER_UP = 2
SPAN_LIMIT = 1023


def case_list(nfft, spc):
    limit = (nfft - 2 * spc) // 2 * 8
    quarter = 4096
    if nfft >= 128:
        return [("pos_s", limit, 0), ("neg_s", -limit, 0),
                ("pos_s_pos_f", limit, quarter), ("neg_s_neg_f", -limit, -quarter),
                ("pos_s_neg_f", limit, -quarter), ("example_48", 48 * 8, quarter)]
    # The clamp cases request spans far beyond the frame, so only the
    # contract, cd_est and the offset estimate are checked there.
    return [("pos_s_pos_f", limit, quarter), ("neg_s_neg_f", -limit, -quarter),
            ("clamp_pos", 2047, 0), ("clamp_neg", -2048, 0)]


def clamp(span):
    return max(-SPAN_LIMIT, min(SPAN_LIMIT, span))


def transmit(rng):
    """One periodic record of RRC-shaped 16QAM at 2 samples per symbol, unit power."""
    levels = np.array([-3, -1, 1, 3])
    symbols = rng.choice(levels, RECORD // 2) + 1j * rng.choice(levels, RECORD // 2)
    up = np.zeros(RECORD, dtype=complex)
    up[::2] = symbols
    freq = np.fft.fftfreq(RECORD, d=0.5)  # in units of Rs
    f = np.abs(freq)
    low, high = (1 - BETA) / 2, (1 + BETA) / 2
    shape = np.where(f <= low, 1.0, 0.0)
    edge = (f > low) & (f <= high)
    shape[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / BETA * (f[edge] - low))))
    signal = np.fft.ifft(np.fft.fft(up) * shape)
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2)), freq


def channel(signal, freq, span, offset):
    """Dispersion as the all-pass of the design overview, then the frequency offset."""
    disp = np.exp(1j * np.pi * span * freq ** 2 / (1 + BETA))
    rx = np.fft.ifft(np.fft.fft(signal) * disp)
    n = np.arange(RECORD)
    return rx * np.exp(2j * np.pi * offset / 65536 * n)


def quantize(x):
    scaled = x * LEVEL / np.sqrt(0.5)
    re = np.clip(np.round(scaled.real), -512, 511).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -512, 511).astype(np.int64)
    return re, im


def float_overlap_save(stream, beats, nfft, spc, cfg_span, offset):
    """Overlap-save in floating point with the exact bank of the chapter."""
    lanes = 2 * spc
    delay = (nfft - lanes) // 2
    k = np.arange(nfft)
    kb = np.where(k < nfft // 2, k, k - nfft)
    d = (kb * (65536 // nfft) - offset + 32768) % 65536 - 32768
    a = np.abs(d).astype(float)
    edge = 19661.0
    q = np.where(a <= edge, a * a, edge * (2 * a - edge))
    coef = np.exp(-2j * np.pi * k * delay / nfft) * np.exp(-2j * np.pi * cfg_span * q / (19.2 * 2 ** 30))
    out = {}
    for b in beats:
        idx = (b * lanes + lanes - nfft + np.arange(nfft)) % RECORD
        out[b] = np.fft.ifft(np.fft.fft(stream[idx]) * coef)[nfft - lanes:]
    return out


def build(args, name, cfg_span, offset, seed):
    rng = np.random.default_rng(seed)
    pols = []
    streams = []
    ideal = []
    for _ in range(2):
        tx, freq = transmit(rng)
        rx = channel(tx, freq, cfg_span / 8.0, offset)
        pols.append(quantize(rx))
        streams.append(pols[-1][0] + 1j * pols[-1][1])
        n = np.arange(RECORD)
        ideal.append(tx * np.exp(2j * np.pi * offset / 65536 * n) * LEVEL / np.sqrt(0.5))
    lanes = 2 * args.spc
    mask = (1 << SMP_W) - 1
    lines = []
    stream = 0
    suspect_beats = {args.suspect_beat}
    beat = 0
    for clock in range(args.clocks):
        valid = clock >= 16 and (clock % IDLE_EVERY) != 0
        value = 0
        if valid:
            for pol in range(1, -1, -1):
                re, im = pols[pol]
                for lane in range(lanes - 1, -1, -1):
                    index = (stream + lane) % RECORD
                    word = ((int(im[index]) & mask) << SMP_W) | (int(re[index]) & mask)
                    value = (value << (2 * SMP_W)) | word
            suspect = beat in suspect_beats
            stream += lanes
            beat += 1
        else:
            suspect = False
        value |= (int(valid) << (2 * lanes * 2 * SMP_W)) | (int(suspect) << (2 * lanes * 2 * SMP_W + 1))
        lines.append(format(value, "x"))
    with open(os.path.join(args.dir, f"in_{name}.hex"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return ideal, streams


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def output_word(x):
    """Round half up and saturate to the 10-bit output word, as the output stage does."""
    top = (1 << (SMP_W - 1)) - 1
    return np.clip(np.floor(x.real + 0.5), -top - 1, top) + 1j * np.clip(np.floor(x.imag + 0.5), -top - 1, top)


def check(args, name, cfg_span, offset, ideal, streams):
    lanes = 2 * args.spc
    log_n = args.nfft.bit_length() - 1
    hist = args.nfft // lanes - 1
    delay = (args.nfft - lanes) // 2
    limit_span = delay * 8
    bin_lat = 4 * log_n + 4
    smp_lat = 8 * log_n + 5
    valid_clocks = [c for c in range(args.clocks) if c >= 16 and (c % IDLE_EVERY) != 0]
    beat_of_clock = {c: b for b, c in enumerate(valid_clocks)}
    problems = []
    outputs = {}
    bins = []
    last = None
    with open(os.path.join(args.dir, f"out_{name}.txt")) as handle:
        for line in handle:
            fields = line.split()
            last = fields
            if int(fields[0]) < POWER_UP:
                continue
            clock = int(fields[0]) - 1
            if fields[1] == "1":
                source = clock - smp_lat
                if source not in beat_of_clock:
                    problems.append(("sample", f"sample beat at clock {clock} has no valid input {smp_lat} "
                                                "clocks earlier"))
                    continue
                data = int(fields[3], 16)
                words = []
                for k in range(2 * lanes):
                    word = data >> (k * 2 * SMP_W)
                    words.append(signed(word & 0x3FF, SMP_W) + 1j * signed((word >> SMP_W) & 0x3FF, SMP_W))
                outputs[beat_of_clock[source]] = (np.array(words), fields[2] == "1")
            if fields[4] == "1":
                bins.append(clock - bin_lat)
    if last is None:
        return False, [("output", "no output file lines")]
    # last clock at which the offset estimate was outside the tolerance
    settle = 0
    estimates = []
    with open(os.path.join(args.dir, f"out_{name}.txt")) as handle:
        for line in handle:
            fields = line.split()
            estimates.append(signed(int(fields[6], 16), 16))
            if int(fields[0]) >= POWER_UP and abs(estimates[-1] - offset) > args.offset_tol:
                settle = int(fields[0])
    # bins contract: one bins beat per sample beat, exactly 4L+1 clocks earlier
    sample_sources = sorted(valid_clocks[b] for b in outputs)
    last_clock = int(last[0]) - 1
    bins = [c for c in bins if c + smp_lat <= last_clock]
    if sorted(bins) != sample_sources:
        problems.append(("bins", f"bins beats {len(bins)} do not pair with sample beats {len(sample_sources)}"))
    # first beats fill the history only
    first = min(outputs) if outputs else None
    if first is None or first < hist:
        problems.append(("history", f"first output beat {first}, history needs {hist}"))
    # suspect window
    for b, (_, suspect) in outputs.items():
        expect = any(b - hist <= s <= b for s in [args.suspect_beat])
        if suspect != expect:
            problems.append(("suspect", f"beat {b}: suspect {suspect}, expected {expect}"))
            break
    # error against the ideal compensation over the last quarter of the run
    beats = sorted(outputs)
    tail = beats[len(beats) * 3 // 4:]
    err = 0.0
    power = 0.0
    for b in tail:
        words = outputs[b][0]
        for pol in range(2):
            idx = (b * lanes + np.arange(lanes) - delay) % RECORD
            ref = ideal[pol][idx]
            got = words[pol * lanes:(pol + 1) * lanes]
            err += float(np.sum(np.abs(got - ref) ** 2))
            power += float(np.sum(np.abs(ref) ** 2))
    err_db = 10 * np.log10(err / power) if power > 0 else 0.0
    # The loss is taken against the floating-point output rounded to the
    # unit's 10-bit output word, which alone costs about 2 dB at -45 dB.
    model_err = 0.0
    word_err = 0.0
    for pol in range(2):
        model = float_overlap_save(streams[pol], tail, args.nfft, args.spc, clamp(cfg_span), offset)
        for b in tail:
            idx = (b * lanes + np.arange(lanes) - delay) % RECORD
            model_err += float(np.sum(np.abs(model[b] - ideal[pol][idx]) ** 2))
            word_err += float(np.sum(np.abs(output_word(model[b]) - ideal[pol][idx]) ** 2))
    model_db = 10 * np.log10(model_err / power) if power > 0 else 0.0
    word_db = 10 * np.log10(word_err / power) if power > 0 else 0.0
    window_start = valid_clocks[tail[0]] if tail else args.clocks
    # The same model with its bank built at the unit's mean estimate over the
    # window tells the datapath's loss from that of the estimate's error,
    # which shifts the group delay. It is printed only.
    mean_estimate = int(round(float(np.mean(estimates[window_start:])))) if estimates[window_start:] else offset
    own_err = 0.0
    for pol in range(2):
        model = float_overlap_save(streams[pol], tail, args.nfft, args.spc, clamp(cfg_span), mean_estimate)
        for b in tail:
            idx = (b * lanes + np.arange(lanes) - delay) % RECORD
            own_err += float(np.sum(np.abs(output_word(model[b]) - ideal[pol][idx]) ** 2))
    own_db = 10 * np.log10(own_err / power) if power > 0 else 0.0
    in_frame = abs(cfg_span) <= limit_span
    final_offset = signed(int(last[6], 16), 16)
    cd_est = signed(int(last[7], 16), 12)
    print(f"cdc_os N={args.nfft} P={args.spc} {name}: span {cfg_span / 8:+.1f} symbols, "
          f"offset {offset:+d}: error {err_db:.1f} dB over {len(tail)} beats "
          f"(floating-point overlap-save {model_db:.1f} dB, {word_db:.1f} dB with the output word), "
          f"offset estimate {final_offset:+d}, settled within {args.offset_tol} from clock {settle}, "
          f"{own_db:.1f} dB with the output word and the bank at the mean estimate {mean_estimate:+d}, "
          f"cd_est {cd_est}, cd_done {last[8]}"
          + ("" if in_frame else ", error not checked beyond the frame"))
    if in_frame and err_db > ERROR_LIMIT_DB:
        problems.append(("error", f"error {err_db:.1f} dB above {ERROR_LIMIT_DB} dB"))
    if in_frame and err_db > word_db + args.loss_limit:
        problems.append(("loss", f"loss {err_db - word_db:.1f} dB against the floating-point model"))
    if abs(final_offset - offset) > args.offset_tol:
        problems.append(("offset", f"offset estimate {final_offset} not within {args.offset_tol} of {offset}"))
    if settle > window_start:
        problems.append(("settle", f"offset estimate settled at clock {settle}, after the error window starts "
                                   f"at {window_start}"))
    if cd_est != clamp(cfg_span) or last[8] != "1" or last[9] != "0":
        problems.append(("cd", f"cd_est {cd_est}, cd_done {last[8]} or cd_fail {last[9]} wrong"))
    return not problems, problems


def float_floor(nfft, spc, span, seed):
    """Error of the floating-point overlap-save against the ideal compensation, no offset, in dB."""
    rng = np.random.default_rng(seed)
    tx, freq = transmit(rng)
    rx = channel(tx, freq, span, 0)
    lanes = 2 * spc
    delay = (nfft - lanes) // 2
    beats = range(256, 256 + 20000 // lanes)
    out = float_overlap_save(rx, beats, nfft, spc, 8 * span, 0)
    err = power = 0.0
    for b in beats:
        ref = tx[(b * lanes + np.arange(lanes) - delay) % RECORD]
        err += float(np.sum(np.abs(out[b] - ref) ** 2))
        power += float(np.sum(np.abs(ref) ** 2))
    return 10 * np.log10(err / power)


# The floor at the span limit depends on the block size 2P as well as on N,
# so the product size and the P=8 sizes are measured side by side.
FLOOR_CASES = [(256, 64, 64), (256, 64, 56), (128, 8, 56), (128, 8, 55), (128, 8, 54), (128, 8, 48),
               (32, 8, 8), (32, 8, 6)]


def floor_report(seed):
    ok = True
    for nfft, spc, span in FLOOR_CASES:
        value = float_floor(nfft, spc, span, seed)
        print(f"N={nfft} P={spc} span {span}: floating-point overlap-save {value:.1f} dB")
        if (nfft, spc, span) == (256, 64, 64):
            ok = value < ERROR_LIMIT_DB
    print(("PASS" if ok else "FAIL") + f" cdc_os_floor: product size below {ERROR_LIMIT_DB} dB at its span limit")
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check", "cases", "floor"])
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--clocks", type=int, default=3200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--suspect-beat", type=int, default=300)
    parser.add_argument("--loss-limit", type=float, default=LOSS_LIMIT_DB)
    parser.add_argument("--offset-tol", type=int, default=OFFSET_TOL)
    parser.add_argument("--dir", default=".")
    args = parser.parse_args()
    global RECORD
    while RECORD < args.clocks * 2 * args.spc:
        RECORD *= 2
    if args.mode == "floor":
        return floor_report(args.seed)
    cases = case_list(args.nfft, args.spc)
    if args.mode == "cases":
        print(" ".join(f"{name}:{span}" for name, span, _ in cases))
        return 0
    failed = []
    for number, (name, span, offset) in enumerate(cases):
        ideal, streams = build(args, name, span, offset, args.seed * 100 + number)
        if args.mode == "check":
            _, problems = check(args, name, span, offset, ideal, streams)
            for _, problem in problems[:5]:
                print(f"  {name}: {problem}")
            # one line per failed check, the first problem of each kind
            for kind in dict.fromkeys(kind for kind, _ in problems):
                check_id = f"cdc_os.n{args.nfft}.{name}.{kind}"
                failed.append(check_id)
                print(f"FAIL {check_id}: " + next(text for k, text in problems if k == kind))
    if args.mode == "check":
        if failed:
            print(f"cdc_os N={args.nfft} P={args.spc}: checks failed: {' '.join(failed)}")
            return 1
        print(f"PASS cdc_os N={args.nfft} P={args.spc}")
        return 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
