#!/usr/bin/env python3
"""Self-check of the channel model against independent calculations."""
import json
import math
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CHAN = os.path.join(ROOT, "model", "chan.py")
OUT = os.path.join(os.environ.get("BUILD", "build"), "chan_test")
BETA = 0.2
BITS = {"qpsk": 1, "16qam": 2, "64qam": 3}

failures = []


def check(name, ok, detail):
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {detail}")
    if not ok:
        failures.append(name)


def run_chan(name, *options):
    out = os.path.join(OUT, name)
    subprocess.run([sys.executable, CHAN, "--out", out, *options], check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(out, "header.json")) as handle:
        header = json.load(handle)
    return out, header


def read_adc(out, spc):
    lanes = 2 * spc
    rows = []
    with open(os.path.join(out, "adc.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5:
                raise ValueError(f"unparsed adc line: {line!r}")
            if fields[0] != "1":
                continue
            beat = [np.frombuffer(bytes.fromhex(f)[::-1], dtype=np.int8) for f in fields[1:]]
            if any(len(b) != lanes for b in beat):
                raise ValueError("adc beat width")
            rows.append(np.stack(beat))
    codes = np.concatenate(rows, axis=1).astype(float)
    return codes[0] + 1j * codes[1], codes[2] + 1j * codes[3]


def read_truth(out):
    rows = []
    with open(os.path.join(out, "truth.txt")) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            rows.append(line.split())
    numbers = np.array([[int(v) for v in r[:7]] for r in rows])
    labels = [r[7] for r in rows], [r[8] for r in rows]
    return numbers, labels


# independent references

def reflected_gray(bits):
    codes = ["0", "1"]
    for _ in range(bits - 1):
        codes = ["0" + c for c in codes] + ["1" + c for c in reversed(codes)]
    return codes


def lfsr_signs(seed, count):
    reg = [(seed >> b) & 1 for b in range(9)]
    out = []
    for _ in range(2 * count):
        bit = reg[8] ^ reg[4]
        out.append(bit)
        reg = [bit] + reg[:8]
    out = np.array(out)
    return 2 * out[0::2] - 1, 2 * out[1::2] - 1


def ber_by_regions(esn0, bits):
    """BER of Gray PAM per dimension by summing the decision regions of every level."""
    side = 2 ** bits
    codes = reflected_gray(bits)
    es = 2 * (side * side - 1) / 3.0
    sigma = math.sqrt(es / esn0 / 2)
    levels = [2 * i - (side - 1) for i in range(side)]
    total = 0.0
    for i, level in enumerate(levels):
        for j in range(side):
            low = -math.inf if j == 0 else levels[j] - 1
            high = math.inf if j == side - 1 else levels[j] + 1
            prob = 0.5 * (math.erfc((low - level) / (sigma * math.sqrt(2))) -
                          math.erfc((high - level) / (sigma * math.sqrt(2))))
            flips = sum(a != b for a, b in zip(codes[i], codes[j]))
            total += prob * flips
    return total / side / bits


def snr_for_ber(ber, bits):
    low, high = -10.0, 60.0
    for _ in range(200):
        mid = (low + high) / 2
        if ber_by_regions(10 ** (mid / 10), bits) > ber:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def rrc_taps(span=40):
    t = np.arange(-2 * span, 2 * span + 1) / 2.0
    taps = np.empty_like(t)
    zero = t == 0
    rest = ~zero
    tr = t[rest]
    taps[zero] = 1 - BETA + 4 * BETA / math.pi
    taps[rest] = (np.sin(math.pi * tr * (1 - BETA)) + 4 * BETA * tr * np.cos(math.pi * tr * (1 + BETA))) / \
        (math.pi * tr * (1 - (4 * BETA * tr) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def matched(signal, count):
    taps = rrc_taps()
    full = np.convolve(signal, taps)
    centre = (len(taps) - 1) // 2
    return full[centre:centre + 2 * count:2]


def slice_levels(values, bits):
    side = 2 ** bits
    index = np.clip(np.floor((values + side) / 2), 0, side - 1).astype(int)
    return 2 * index - (side - 1)


# checks

def awgn_checks(mod, symbols, seed):
    bits = BITS[mod]
    out, header = run_chan(f"awgn_{mod}", "--mod", mod, "--snr-at-ber", "2e-2", "--symbols", str(symbols),
                           "--seed", str(seed))
    target = snr_for_ber(2e-2, bits)
    check(f"{mod} theory", abs(header["esn0_db"] - target) < 0.01,
          f"chan Es/N0 {header['esn0_db']:.3f} dB, region sum {target:.3f} dB")

    numbers, labels = read_truth(out)
    count = len(numbers)
    x, y = read_adc(out, header["spc"])
    edge = 64
    keep = slice(edge, count - edge)
    table = reflected_gray(bits)
    errors = 0
    checked = 0
    for pol, signal in enumerate((x, y)):
        z = matched(signal, count)[keep]
        sent = (numbers[keep, 3 + 2 * pol] + 1j * numbers[keep, 4 + 2 * pol]).astype(complex)
        gain = np.vdot(sent, z) / np.vdot(sent, sent)
        noise = np.mean(np.abs(z - gain * sent) ** 2)
        grid = 2 * (4 ** bits - 1) / 3.0
        snr = 10 * np.log10(np.abs(gain) ** 2 * grid / noise)
        check(f"{mod} snr pol {pol}", abs(snr - header["esn0_db"]) < 0.15,
              f"measured {snr:.3f} dB, target {header['esn0_db']:.3f} dB")

        # ideal slicer, labels from the reflected code
        got = z / gain
        li = slice_levels(got.real, bits)
        lq = slice_levels(got.imag, bits)
        side = 2 ** bits
        rx = [table[(a + side - 1) // 2] + table[(b + side - 1) // 2] for a, b in zip(li, lq)]
        tx = labels[pol][edge:count - edge]
        rx_bits = np.frombuffer("".join(rx).encode(), dtype=np.uint8)
        tx_bits = np.frombuffer("".join(tx).encode(), dtype=np.uint8)
        errors += int(np.sum(rx_bits != tx_bits))
        checked += len(tx_bits)

        # labels of the transmitted levels
        expect = [table[(a + side - 1) // 2] + table[(b + side - 1) // 2]
                  for a, b in zip(numbers[:, 3 + 2 * pol], numbers[:, 4 + 2 * pol])]
        check(f"{mod} labels pol {pol}", expect == labels[pol], "truth labels against the reflected Gray code")

    ber = errors / checked
    equivalent = snr_for_ber(ber, bits)
    check(f"{mod} ber", abs(equivalent - target) < 0.15,
          f"{errors} errors in {checked} bits, BER {ber:.4e} (theory 2e-2), {equivalent - target:+.3f} dB")
    return out, numbers, labels


def frame_checks(numbers, mod):
    corner = 2 ** BITS[mod] - 1
    pos = numbers[:, 1]
    kind = numbers[:, 2]
    expect = np.where(pos < 64, 1, np.where(pos % 32 == 0, 2, 0))
    check("frame kinds", np.array_equal(kind, expect), "kind against position for every symbol")
    pilots = np.count_nonzero(expect[:8192] == 2)
    check("pilot count", pilots == 254, f"{pilots} pilots in the first superframe")

    bad = 0
    for pol, (train_seed, pilot_seed) in enumerate(((0x00E, 0x1FF), (0x05C, 0x0AA))):
        ti, tq = lfsr_signs(train_seed, 64)
        pi_, pq = lfsr_signs(pilot_seed, 254)
        for row in numbers[kind > 0]:
            p = row[1]
            si, sq = (ti[p], tq[p]) if p < 64 else (pi_[(p - 64) // 32], pq[(p - 64) // 32])
            bad += (row[3 + 2 * pol], row[4 + 2 * pol]) != (si * corner, sq * corner)
    check("known symbols", bad == 0, f"{bad} training or pilot symbols differ from the sequences")


def gray_example(numbers, labels):
    rows = np.flatnonzero((numbers[:, 3] == 1) & (numbers[:, 4] == -3))
    got = {labels[0][r] for r in rows}
    check("gray example", len(rows) > 0 and got == {"1100"}, f"16QAM (+57, -171) labelled {sorted(got)}")


def cd_checks(symbols, seed):
    common = ["--mod", "16qam", "--no-noise", "--symbols", str(symbols), "--seed", str(seed)]
    ref_out, _ = run_chan("cd_ref", *common)
    cd_out, header = run_chan("cd_48", *common, "--cd", "48")
    ref_num, _ = read_truth(ref_out)
    cd_num, _ = read_truth(cd_out)
    check("cd same symbols", np.array_equal(ref_num, cd_num), "both runs carry the same symbols")

    ref_x, _ = read_adc(ref_out, header["spc"])
    cd_x, _ = read_adc(cd_out, header["spc"])
    count = len(ref_x)
    freq = (np.arange(count) + count // 2) % count - count // 2
    freq = freq * 2.0 / count
    phase = math.pi * 48 * freq ** 2 / (1 + BETA)
    inner = slice(400, count - 400)

    def residual(signal):
        a, b = signal[inner], ref_x[inner]
        gain = np.vdot(b, a) / np.vdot(b, b)
        return 10 * np.log10(np.mean(np.abs(a - gain * b) ** 2) / np.mean(np.abs(gain * b) ** 2))

    undone = np.fft.ifft(np.fft.fft(cd_x) * np.exp(-1j * phase))
    doubled = np.fft.ifft(np.fft.fft(cd_x) * np.exp(1j * phase))
    check("cd applied", residual(cd_x) > -10, f"dispersed against reference {residual(cd_x):.1f} dB")
    check("cd wrong sign", residual(doubled) > -10, f"sign-flipped inverse {residual(doubled):.1f} dB")
    check("cd inverted", residual(undone) < -30, f"inverse all-pass against reference {residual(undone):.1f} dB")

    # noise-free reference carries every symbol exactly
    z = matched(ref_x, len(ref_num))[64:-64]
    gain = np.vdot(ref_num[64:-64, 3] + 1j * ref_num[64:-64, 4], z) / np.sum(
        np.abs(ref_num[64:-64, 3] + 1j * ref_num[64:-64, 4]) ** 2)
    got = z / gain
    same = np.array_equal(slice_levels(got.real, 2), ref_num[64:-64, 3]) and \
        np.array_equal(slice_levels(got.imag, 2), ref_num[64:-64, 4])
    known = ref_num[64:-64, 2] > 0
    check("known symbols on the wire", same and known.any(),
          f"noise-free X slices equal truth over {len(z)} symbols, {np.count_nonzero(known)} known")


def phase_jump_checks(symbols, seed):
    common = ["--mod", "16qam", "--no-noise", "--symbols", str(symbols), "--seed", str(seed)]
    jumps = [(4000, 90.0), (9001, -37.5)]
    ref_out, header = run_chan("jump_ref", *common)
    jump_out, _ = run_chan("jump", *common, *[f"--phase-jump={s}:{d}" for s, d in jumps])
    ref_num, _ = read_truth(ref_out)
    jump_num, _ = read_truth(jump_out)
    check("jump same symbols", np.array_equal(ref_num, jump_num), "both runs carry the same symbols")

    # At zero ppm and zero timing ADC sample n is taken at symbol time n/2, so
    # a jump at symbol s turns samples 2s-1 on.
    ref = np.concatenate(read_adc(ref_out, header["spc"]))
    got = np.concatenate(read_adc(jump_out, header["spc"]))
    count = len(ref) // 2
    sample = np.arange(2 * count) % count
    edges = [0] + [2 * s - 1 for s, _ in jumps] + [count]
    turn = 0.0
    for k in range(len(edges) - 1):
        if k:
            turn += jumps[k - 1][1]
        inside = (sample >= edges[k]) & (sample < edges[k + 1])
        a, b = got[inside], ref[inside]
        gain = np.vdot(b, a) / np.vdot(b, b)
        angle = np.degrees(np.angle(gain))
        worst = np.max(np.abs(a - b * abs(gain) * np.exp(1j * np.radians(turn))))
        wrapped = (angle - turn + 180) % 360 - 180
        check(f"jump phase {k}", abs(wrapped) < 0.2 and worst < 3,
              f"samples {edges[k]} to {edges[k + 1] - 1}: turned {angle:.2f} degrees against {turn:.2f}, "
              f"worst sample {worst:.2f} LSB from the turned reference")


def los_checks(symbols, seed):
    start, length = 6000, 1000
    out, header = run_chan("los", "--mod", "16qam", "--los", f"{start}:{length}", "--symbols", str(symbols),
                           "--seed", str(seed))
    x, y = read_adc(out, header["spc"])
    codes = np.concatenate([x, y])
    count = len(x)
    sample = np.arange(2 * count) % count

    # At zero ppm ADC sample n is taken at symbol time n/2, so the loss covers
    # samples 2*start to 2*(start+length)-1, where neither signal nor noise is left.
    inside = (sample >= 2 * start) & (sample < 2 * (start + length))
    before = (sample >= 2 * (start - length)) & (sample < 2 * start)
    silent = np.max(np.abs(codes[inside]))
    power = np.mean(np.abs(codes[before]) ** 2)
    check("los silent", silent == 0 and power > 100,
          f"largest code over the loss {silent:.0f}, mean power {power:.0f} before it")


def main():
    os.makedirs(OUT, exist_ok=True)
    try:
        out, numbers, labels = awgn_checks("64qam", 1 << 17, 5)
        frame_checks(numbers, "64qam")
        out, numbers, labels = awgn_checks("16qam", 1 << 17, 6)
        gray_example(numbers, labels)
        awgn_checks("qpsk", 1 << 16, 7)
        cd_checks(1 << 14, 8)
        phase_jump_checks(1 << 14, 9)
        los_checks(1 << 14, 10)
    except Exception as error:
        check("run", False, f"{type(error).__name__}: {error}")
    if failures:
        print(f"FAIL chan: {len(failures)} checks failed: {' '.join(failures)}")
        return 1
    print("PASS chan")
    return 0


if __name__ == "__main__":
    sys.exit(main())
