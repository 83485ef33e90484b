#!/usr/bin/env python3
"""Dual-polarization coherent channel and ADC vector generator."""
import argparse
import json
import os
import sys
import time

import numpy as np

BAUD = 38.4e9
ROLLOFF = 0.2
SF_LEN = 8192
TRAIN_LEN = 64
PILOT_GAP = 32
# default length: the 2^19-symbol lock budget and 2^17 symbols of traffic after it
DEFAULT_SUPERFRAMES = 80
ADC_BITS = 8
SEQ_SEEDS = {"x_train": 0x00E, "y_train": 0x05C, "x_pilot": 0x1FF, "y_pilot": 0x0AA}
DIM_BITS = {"qpsk": 1, "16qam": 2, "64qam": 3}
GRID = {"qpsk": 128, "16qam": 57, "64qam": 28}

KIND_PAYLOAD, KIND_TRAIN, KIND_PILOT, KIND_INSERTED = 0, 1, 2, 3

IMPAIRMENT_ORDER = [
    "rrc pulse shaping, roll-off 0.2, 2 samples per symbol",
    "dispersion all-pass H(f) = exp(j pi S (f/Rs)^2 / (1+beta))",
    "polarization rotation at --sop-rate with the phase --sop-phase, then DGD between the fixed axes",
    "polarization-dependent loss",
    "loss of signal, dropouts and polarization swap",
    "laser phase noise",
    "frequency offset",
    "awgn",
    "i/q imbalance",
    "adc clock offset (resampling)",
    "tributary gain, dc offset, clipping burst gain",
    "quantization to 8 bits and clipping",
    "tributary skew",
    "adc valid gaps",
]


# sequences and labels

def lfsr_bits(seed, count):
    state = seed
    out = np.empty(count, dtype=np.int64)
    for n in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        out[n] = bit
        state = ((state << 1) | bit) & 0x1FF
    return out


def known_signs(seed, count):
    bits = lfsr_bits(seed, 2 * count)
    return 2 * bits[0::2] - 1, 2 * bits[1::2] - 1


def gray(index):
    return index ^ (index >> 1)


def gray_inverse(code, bits):
    index = code.copy()
    shift = 1
    while shift < bits:
        index ^= index >> shift
        shift <<= 1
    return index


def frame_kinds():
    kinds = np.zeros(SF_LEN, dtype=np.int64)
    kinds[:TRAIN_LEN] = KIND_TRAIN
    kinds[TRAIN_LEN::PILOT_GAP] = KIND_PILOT
    return kinds


# awgn theory

def ber_gray_qam(esn0, mod):
    """Exact BER of Gray-coded square QAM in AWGN (Cho and Yoon)."""
    from scipy.special import erfc
    bits = DIM_BITS[mod]
    side = 2 ** bits
    order = side * side
    arg = np.sqrt(3.0 * esn0 / (2.0 * (order - 1)))
    total = 0.0
    for k in range(1, bits + 1):
        part = 0.0
        for i in range(int((1 - 2.0 ** -k) * side)):
            weight = (-1) ** int(i * 2 ** (k - 1) / side)
            weight *= 2 ** (k - 1) - int(i * 2 ** (k - 1) / side + 0.5)
            part += weight * erfc((2 * i + 1) * arg)
        total += part / side
    return total / bits


def esn0_for_ber(ber, mod):
    from scipy.optimize import brentq
    return brentq(lambda db: ber_gray_qam(10 ** (db / 10), mod) - ber, -10.0, 60.0, xtol=1e-9)


# filters

def rrc_response(freq):
    """Root-raised-cosine amplitude at frequency in symbol rates."""
    mag = np.abs(freq)
    low = (1 - ROLLOFF) / 2
    high = (1 + ROLLOFF) / 2
    resp = np.zeros_like(mag)
    resp[mag <= low] = 1.0
    edge = (mag > low) & (mag <= high)
    resp[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / ROLLOFF * (mag[edge] - low))))
    return resp


def cd_response(freq, span):
    return np.exp(1j * np.pi * span * freq ** 2 / (1 + ROLLOFF))


def sample_freqs(count):
    """Baseband frequency of each FFT bin, in symbol rates, at 2 samples per symbol."""
    return np.fft.fftfreq(count, d=0.5)


def interpolate(signal, times, half=16, beta=8.0, chunk=1 << 16):
    """Kaiser-windowed sinc interpolation at fractional sample times."""
    out = np.empty(len(times), dtype=complex)
    taps = np.arange(-half + 1, half + 1)
    for start in range(0, len(times), chunk):
        when = times[start:start + chunk]
        base = np.floor(when).astype(np.int64)
        frac = when - base
        offset = taps[None, :] - frac[:, None]
        ratio = np.clip(offset / half, -1.0, 1.0)
        kernel = np.sinc(offset) * np.i0(beta * np.sqrt(1 - ratio ** 2)) / np.i0(beta)
        index = np.clip(base[:, None] + taps[None, :], 0, len(signal) - 1)
        out[start:start + chunk] = np.sum(signal[index] * kernel, axis=1)
    return out


# option parsing helpers

def interval(text):
    parts = text.split(":")
    if len(parts) != 2:
        raise argparse.ArgumentTypeError("expected START:LEN in symbols")
    return int(parts[0]), int(parts[1])


def burst(text):
    parts = text.split(":")
    if len(parts) not in (2, 3):
        raise argparse.ArgumentTypeError("expected START:LEN[:GAIN_DB]")
    gain = float(parts[2]) if len(parts) == 3 else 12.0
    return int(parts[0]), int(parts[1]), gain


def shift(text):
    parts = text.split(":")
    if len(parts) != 2 or parts[1] not in ("+1", "-1", "1"):
        raise argparse.ArgumentTypeError("expected SYMBOL:+1 (gain) or SYMBOL:-1 (loss)")
    return int(parts[0]), 1 if parts[1] in ("+1", "1") else -1


def phase_jump(text):
    parts = text.split(":")
    if len(parts) != 2:
        raise argparse.ArgumentTypeError("expected SYMBOL:DEGREES")
    return int(parts[0]), float(parts[1])


def parse_args(argv):
    p = argparse.ArgumentParser(description="Coherent DP-QAM channel and ADC vectors.")
    p.add_argument("--mod", choices=sorted(DIM_BITS), default="16qam")
    p.add_argument("--snr-at-ber", type=float, default=2e-2,
                   help="target pre-FEC BER; Es/N0 per polarization from exact Gray QAM theory")
    p.add_argument("--margin", type=float, default=0.0, help="dB added to that Es/N0")
    p.add_argument("--snr-db", type=float, default=None, help="Es/N0 in dB, overrides --snr-at-ber")
    p.add_argument("--no-noise", action="store_true", help="leave out the AWGN")
    p.add_argument("--cd", type=float, default=0.0,
                   help="dispersion span S in symbols (group-delay spread over the occupied band)")
    p.add_argument("--dgd", type=float, default=0.0, help="differential group delay in symbol periods")
    p.add_argument("--sop-rate", type=float, default=0.0, help="polarization rotation in rad per symbol")
    p.add_argument("--sop-angle", type=float, default=0.0, help="initial rotation angle in degrees")
    p.add_argument("--sop-phase", type=float, default=0.0,
                   help="phase in degrees between the polarizations' shares of the rotation "
                        "(x = cos a X - sin a e^-jp Y, y = sin a e^jp X + cos a Y)")
    p.add_argument("--pdl", type=float, default=0.0, help="polarization-dependent loss in dB")
    p.add_argument("--pdl-angle", type=float, default=0.0, help="axis of the PDL in degrees")
    p.add_argument("--fo", type=float, default=0.0, help="frequency offset in Hz")
    p.add_argument("--linewidth", type=float, default=0.0, help="combined laser linewidth in Hz")
    p.add_argument("--phase0", type=float, default=0.0, help="carrier phase at symbol 0 in degrees")
    p.add_argument("--phase-jump", type=phase_jump, action="append", default=[], metavar="SYMBOL:DEGREES",
                   help="carrier phase step by DEGREES from half a symbol before SYMBOL on, in symbol "
                        "periods after symbol 0, repeatable")
    p.add_argument("--ppm", type=float, default=0.0, help="ADC clock fast by this many ppm (0 to 1000)")
    p.add_argument("--timing", type=float, default=0.0,
                   help="time of ADC sample 0 after the centre of symbol 0, in samples")
    p.add_argument("--clip", type=float, default=0.0, help="fraction of samples beyond ADC full scale")
    p.add_argument("--skew", type=int, nargs=4, default=[0, 0, 0, 0], metavar=("XI", "XQ", "YI", "YQ"),
                   help="delay per tributary in ADC samples (-8 to 8)")
    p.add_argument("--dc", type=float, nargs=4, default=[0.0] * 4, metavar=("XI", "XQ", "YI", "YQ"),
                   help="DC offset per tributary in ADC LSB")
    p.add_argument("--iq-gain", type=float, nargs=2, default=[0.0, 0.0], metavar=("X", "Y"),
                   help="Q gain relative to I per polarization in dB")
    p.add_argument("--iq-phase", type=float, nargs=2, default=[0.0, 0.0], metavar=("X", "Y"),
                   help="Q phase error per polarization in degrees")
    p.add_argument("--trib-gain", type=float, nargs=4, default=[0.0] * 4, metavar=("XI", "XQ", "YI", "YQ"),
                   help="receiver gain per tributary in dB, after the ADC scale is set")
    p.add_argument("--adc-rms", type=float, default=None,
                   help="ADC scale set to this RMS in codes per tributary instead of by --clip")
    p.add_argument("--los", type=interval, action="append", default=[], metavar="START:LEN",
                   help="loss-of-signal interval in symbols, repeatable; the light is lost before the "
                        "receiver, so the channel's noise is left out too and only the ADC quantization remains")
    p.add_argument("--los-swap", action="store_true", help="swap polarizations after each LOS interval")
    p.add_argument("--dropout", type=interval, action="append", default=[], metavar="START:LEN",
                   help="short signal dropout in symbols, repeatable")
    p.add_argument("--clip-burst", type=burst, action="append", default=[], metavar="START:LEN[:DB]",
                   help="extra gain before the ADC over an interval, default 12 dB, repeatable")
    p.add_argument("--shift", type=shift, action="append", default=[], metavar="SYMBOL:+1|-1",
                   help="insert (+1) or delete (-1) one transmitted symbol at SYMBOL, repeatable")
    p.add_argument("--gap-prob", type=float, default=0.0, help="probability of an idle ADC clock")
    p.add_argument("--gap-pattern", default="", help="repeating valid pattern of 1 and 0 per clock")
    p.add_argument("--frame-offset", type=int, default=0, help="superframe position of symbol 0")
    length = p.add_mutually_exclusive_group()
    length.add_argument("--superframes", type=int, default=None,
                        help=f"length in superframes of {SF_LEN} symbols, {DEFAULT_SUPERFRAMES} unless --symbols "
                             "is given, which covers the lock budget of 2^19 symbols and 2^17 symbols after it")
    length.add_argument("--symbols", type=int, default=None, help="length in symbols")
    p.add_argument("--spc", type=int, default=8, help="symbols per clock P; a beat has 2P samples")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--out", required=True, help="output directory")
    args = p.parse_args(argv)

    if not 0 <= args.ppm <= 1000:
        p.error("--ppm must be within 0 to 1000")
    if not 0 <= args.clip < 0.5:
        p.error("--clip must be within 0 and 0.5")
    if args.adc_rms is not None and (args.clip or not 0 < args.adc_rms < 2 ** (ADC_BITS - 1)):
        p.error("--adc-rms takes a level within 0 and 127 codes and no --clip")
    if any(abs(s) > 8 for s in args.skew):
        p.error("--skew must be within -8 to 8")
    if args.gap_pattern and set(args.gap_pattern) - {"0", "1"}:
        p.error("--gap-pattern takes 0 and 1 only")
    if args.gap_pattern and "1" not in args.gap_pattern:
        p.error("--gap-pattern needs at least one 1")
    if not 0 <= args.gap_prob < 1:
        p.error("--gap-prob must be within 0 and 1")
    return args


# transmitter

def transmit(args, count, guard, rng):
    """Symbol levels, labels, positions and kinds for guard + count + guard symbols."""
    bits = DIM_BITS[args.mod]
    side = 2 ** bits
    corner = side - 1
    total = count + 2 * guard

    kinds_sf = frame_kinds()
    pilot_slots = np.flatnonzero(kinds_sf == KIND_PILOT)
    known = {}
    for pol, name in ((0, "x"), (1, "y")):
        ti, tq = known_signs(SEQ_SEEDS[name + "_train"], TRAIN_LEN)
        pi_, pq = known_signs(SEQ_SEEDS[name + "_pilot"], len(pilot_slots))
        si = np.zeros(SF_LEN, dtype=np.int64)
        sq = np.zeros(SF_LEN, dtype=np.int64)
        si[:TRAIN_LEN], sq[:TRAIN_LEN] = ti, tq
        si[pilot_slots], sq[pilot_slots] = pi_, pq
        known[pol] = (si * corner, sq * corner)

    # positions with the one-symbol shifts applied
    position = (args.frame_offset - guard + np.arange(total)) % SF_LEN
    kind = kinds_sf[position]
    for symbol, sign in sorted(args.shift, reverse=True):
        at = guard + symbol
        if sign < 0:
            position = np.delete(position, at)
            kind = np.delete(kind, at)
        else:
            position = np.insert(position, at, -1)
            kind = np.insert(kind, at, KIND_INSERTED)
    position = position[:total] if len(position) >= total else np.concatenate(
        [position, (position[-1] + 1 + np.arange(total - len(position))) % SF_LEN])
    kind = kind[:total] if len(kind) >= total else np.concatenate(
        [kind, kinds_sf[position[len(kind):]]])

    levels = np.zeros((2, 2, total), dtype=np.int64)
    labels = np.zeros((2, total), dtype=np.int64)
    is_known = (kind == KIND_TRAIN) | (kind == KIND_PILOT)
    for pol in (0, 1):
        code_i = rng.integers(0, side, total)
        code_q = rng.integers(0, side, total)
        lev_i = 2 * gray_inverse(code_i, bits) - corner
        lev_q = 2 * gray_inverse(code_q, bits) - corner
        lev_i[is_known] = known[pol][0][position[is_known]]
        lev_q[is_known] = known[pol][1][position[is_known]]
        levels[pol, 0] = lev_i
        levels[pol, 1] = lev_q
        labels[pol] = (gray((lev_i + corner) // 2) << bits) | gray((lev_q + corner) // 2)
    return levels, labels, position, kind


# channel

def symbol_mask(intervals, times):
    mask = np.zeros(len(times), dtype=bool)
    for start, length in intervals:
        mask |= (times >= start) & (times < start + length)
    return mask


def run(args):
    started = time.time()
    rng = np.random.default_rng(args.seed)
    bits = DIM_BITS[args.mod]
    side = 2 ** bits
    spc = args.spc
    beat = 2 * spc
    if args.symbols is not None:
        count = args.symbols
    else:
        count = SF_LEN * (args.superframes if args.superframes is not None else DEFAULT_SUPERFRAMES)

    # block length, guards absorb the circular filters at both ends
    guard = int(abs(args.cd) + abs(args.dgd)) + 256
    total = count + 2 * guard
    total = -(-total // 4096) * 4096
    guard = (total - count) // 2
    total = count + 2 * guard

    levels, labels, position, kind = transmit(args, count, guard, rng)

    # pulse shaping and dispersion
    samples = 2 * total
    freq = sample_freqs(samples)
    shaping = rrc_response(freq) * cd_response(freq, args.cd)
    upsampled = np.zeros((2, samples), dtype=complex)
    upsampled[:, 0::2] = levels[:, 0] + 1j * levels[:, 1]
    field = np.fft.ifft(np.fft.fft(upsampled, axis=1) * shaping, axis=1)
    # scale the measured power to the payload grid, so training and pilot corners
    # do not raise the noise and the payload BER meets the theory
    sent = levels[:, :, guard:guard + count]
    sent_energy = np.mean(sent[:, 0] ** 2 + sent[:, 1] ** 2)
    grid_energy = 2 * (side * side - 1) / 3.0
    tx_power = np.mean(np.abs(field[:, 2 * guard:2 * (guard + count)]) ** 2) * grid_energy / sent_energy
    t_sym = (np.arange(samples) - 2 * guard) / 2.0

    # rotating polarization state, then DGD
    angle = np.deg2rad(args.sop_angle) + args.sop_rate * t_sym
    cos_a, sin_a = np.cos(angle), np.sin(angle)
    turn = np.exp(1j * np.deg2rad(args.sop_phase))
    field = np.stack([cos_a * field[0] - sin_a * np.conj(turn) * field[1], sin_a * turn * field[0] + cos_a * field[1]])
    if args.dgd:
        delay = np.exp(-1j * np.pi * freq * args.dgd)
        spectrum = np.fft.fft(field, axis=1)
        spectrum[0] *= 1 / delay
        spectrum[1] *= delay
        field = np.fft.ifft(spectrum, axis=1)

    # polarization-dependent loss
    if args.pdl:
        theta = np.deg2rad(args.pdl_angle)
        rot = np.array([[np.cos(theta), np.sin(theta)], [-np.sin(theta), np.cos(theta)]])
        loss = np.diag([1.0, 10 ** (-args.pdl / 20)])
        field = (rot.T @ loss @ rot) @ field

    # loss of signal, dropouts, swap on return
    off = symbol_mask(args.los + args.dropout, t_sym)
    if args.los_swap:
        swapped = np.zeros(samples, dtype=bool)
        for start, length in args.los:
            swapped ^= t_sym >= start + length
        field[:, swapped] = field[::-1, swapped]
    field[:, off] = 0

    # phase noise and frequency offset
    phase = np.full(samples, np.deg2rad(args.phase0))
    if args.linewidth:
        steps = rng.normal(0.0, np.sqrt(2 * np.pi * args.linewidth / (2 * BAUD)), samples)
        walk = np.cumsum(steps)
        phase += walk - walk[2 * guard]
    # A jump takes effect half a symbol before the symbol's centre, so that
    # the symbol and every one after it carry the new phase.
    for symbol, degrees in args.phase_jump:
        phase[t_sym >= symbol - 0.5] += np.deg2rad(degrees)
    phase += 2 * np.pi * args.fo / (2 * BAUD) * (np.arange(samples) - 2 * guard)
    field *= np.exp(1j * phase)

    # awgn
    if args.snr_db is not None:
        esn0_db = args.snr_db
    else:
        esn0_db = esn0_for_ber(args.snr_at_ber, args.mod) + args.margin
    noise_var = 2 * tx_power / 10 ** (esn0_db / 10)
    if not args.no_noise:
        noise = np.sqrt(noise_var / 2) * (rng.normal(size=field.shape) + 1j * rng.normal(size=field.shape))
        # The light is lost before the receiver, so its noise goes too.
        noise[:, symbol_mask(args.los, t_sym)] = 0
        field += noise

    # receiver i/q imbalance
    for pol in (0, 1):
        gain = 10 ** (args.iq_gain[pol] / 20)
        err = np.deg2rad(args.iq_phase[pol])
        real, imag = field[pol].real, field[pol].imag
        field[pol] = real + 1j * gain * (imag * np.cos(err) - real * np.sin(err))

    # adc clock offset, tributaries delayed by their skew
    ratio = 1.0 + args.ppm * 1e-6
    adc_count = int(np.floor(2 * count * ratio)) // beat * beat
    reach = np.arange(-8, adc_count + 8)
    when = 2 * guard + args.timing + reach / ratio
    sampled = np.stack([interpolate(field[pol], when) for pol in (0, 1)])
    trib = np.stack([sampled[0].real, sampled[0].imag, sampled[1].real, sampled[1].imag])
    adc_sym = (when - 2 * guard) / 2.0

    # full scale from the undisturbed samples
    disturbed = symbol_mask(args.los + args.dropout + [(s, n) for s, n, _ in args.clip_burst], adc_sym)
    magnitude = np.abs(trib[:, ~disturbed]).ravel()
    if args.adc_rms is not None:
        full_scale = np.sqrt(np.mean(magnitude ** 2)) * (2 ** (ADC_BITS - 1) - 1) / args.adc_rms
    else:
        full_scale = np.quantile(magnitude, 1 - args.clip) if args.clip > 0 else magnitude.max()
    lsb = full_scale / (2 ** (ADC_BITS - 1) - 1)

    # tributary gains, dc offset and clipping bursts
    trib = trib * 10 ** (np.asarray(args.trib_gain)[:, None] / 20)
    trib = trib + np.asarray(args.dc)[:, None] * lsb
    for start, length, gain_db in args.clip_burst:
        trib[:, symbol_mask([(start, length)], adc_sym)] *= 10 ** (gain_db / 20)

    # quantization and clipping
    codes = np.clip(np.round(trib / lsb), -(2 ** (ADC_BITS - 1)), 2 ** (ADC_BITS - 1) - 1).astype(np.int64)
    clipped = np.mean(np.abs(trib[:, ~disturbed]) > full_scale) if adc_count else 0.0
    rails = np.mean((codes[:, 8:-8] == 127) | (codes[:, 8:-8] == -128))

    # tributary skew, positive delays
    skewed = np.stack([codes[t, 8 - args.skew[t]:8 - args.skew[t] + adc_count] for t in range(4)])

    # beats with idle clocks
    beats = adc_count // beat
    pattern = args.gap_pattern
    valid = []
    taken = 0
    clock = 0
    while taken < beats:
        if pattern:
            on = pattern[clock % len(pattern)] == "1"
        else:
            on = rng.random() >= args.gap_prob
        valid.append(on)
        taken += on
        clock += 1

    os.makedirs(args.out, exist_ok=True)
    write_adc(os.path.join(args.out, "adc.txt"), skewed, valid, beat)
    keep = slice(guard, guard + count)
    write_truth(os.path.join(args.out, "truth.txt"), levels[:, :, keep], labels[:, keep],
                position[keep], kind[keep], bits)

    header = {
        "format": "dvk-chan 1",
        "command": " ".join(sys.argv),
        "params": {k: v for k, v in vars(args).items()},
        "units": {
            "cd": "symbols, spread of group delay over the occupied band (1+beta)Rs",
            "dgd": "symbol periods between the fixed principal axes",
            "sop_rate": "rad per symbol", "fo": "Hz", "linewidth": "Hz",
            "ppm": "ADC clock fast, parts per million", "skew": "ADC samples, positive is late",
            "dc": "ADC LSB", "pdl": "dB", "symbols": "time in symbol periods after symbol 0",
        },
        "baud": BAUD, "rolloff": ROLLOFF, "samples_per_symbol": 2,
        "modulation": args.mod, "bits_per_dim": bits, "grid_step": GRID[args.mod],
        "esn0_db": esn0_db,
        "esn0_theory_db": esn0_for_ber(args.snr_at_ber, args.mod),
        "ber_theory": ber_gray_qam(10 ** (esn0_db / 10), args.mod),
        "ber_expression": "exact BER of Gray-coded square QAM (Cho and Yoon), root by brentq",
        "snr_definition": "Es/N0 per polarization, Es the mean energy of the uniform payload grid "
                          "(training and pilots excluded), noise per complex sample 2 P_grid / (Es/N0)",
        "noise_var_per_level2": float(noise_var),
        "signal_power_per_level2": float(tx_power),
        "adc_full_scale_per_level": float(full_scale),
        "adc_lsb_per_level": float(lsb),
        "clipped_fraction": float(clipped),
        "rail_code_fraction": float(rails),
        "adc_samples": int(adc_count),
        "adc_sample_period": 1.0 / ratio,
        "adc_first_sample_time": args.timing,
        "spc": spc, "beats": int(beats), "clocks": len(valid),
        "symbols": int(count),
        "impairment_order": IMPAIRMENT_ORDER,
        "files": {
            "adc.txt": "one line per ADC clock: valid, then XI XQ YI YQ as hex buses of 2P bytes, "
                       "lane 0 in the low byte, two's complement codes; idle lines carry zeros",
            "truth.txt": "one line per transmitted symbol: n, superframe position (-1 inserted), "
                         "kind (0 payload 1 training 2 pilot 3 inserted), XI XQ YI YQ levels "
                         "(odd, times grid_step), X label, Y label (bits, slot 0 first)",
        },
        "run_seconds": round(time.time() - started, 2),
    }
    with open(os.path.join(args.out, "header.json"), "w") as handle:
        json.dump(header, handle, indent=1)
    return header


# output files

def write_adc(path, codes, valid, beat):
    data = (codes & 0xFF).astype(np.uint8)
    beats = codes.shape[1] // beat
    # lane 0 in the low byte means the highest lane prints first
    grouped = data.reshape(4, beats, beat)[:, :, ::-1]
    hexes = [[grouped[t, b].tobytes().hex() for b in range(beats)] for t in range(4)]
    zeros = "0" * (2 * beat)
    lines = []
    index = 0
    for on in valid:
        if on:
            lines.append(f"1 {hexes[0][index]} {hexes[1][index]} {hexes[2][index]} {hexes[3][index]}")
            index += 1
        else:
            lines.append(f"0 {zeros} {zeros} {zeros} {zeros}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_truth(path, levels, labels, position, kind, bits):
    width = 2 * bits
    names = [format(v, f"0{width}b") for v in range(1 << width)]
    rows = zip(range(len(position)), position.tolist(), kind.tolist(),
               levels[0, 0].tolist(), levels[0, 1].tolist(), levels[1, 0].tolist(), levels[1, 1].tolist(),
               labels[0].tolist(), labels[1].tolist())
    with open(path, "w") as handle:
        handle.write("# n pos kind xi xq yi yq xlabel ylabel\n")
        handle.write("".join(f"{n} {p} {k} {a} {b} {c} {d} {names[x]} {names[y]}\n"
                             for n, p, k, a, b, c, d, x, y in rows))


def main(argv=None):
    args = parse_args(sys.argv[1:] if argv is None else argv)
    header = run(args)
    print(f"chan: {header['symbols']} symbols, {header['beats']} beats in {header['clocks']} clocks, "
          f"Es/N0 {header['esn0_db']:.3f} dB, clipped {header['clipped_fraction']:.4f}, "
          f"{header['run_seconds']} s -> {args.out}")


if __name__ == "__main__":
    main()
