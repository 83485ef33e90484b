#!/usr/bin/env python3
"""CDC model: FFT against numpy (fft), overlap-save against the ideal undispersed signal."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

BETA = 0.2
LANES = 2 * SPC


def rounding_rms(stages):
    """Expected RMS error of the scaled pipeline from uniform rounding at every stage."""
    total = 0.0
    for s in range(stages):
        injected = 2 / 12 * (1 + (s & 1)) / 2
        gain = 1.0
        for later in range(s + 1, stages):
            gain *= 2.0 if later & 1 == 0 else 0.5
        total += injected * gain
    return math.sqrt(total)


def fft_checks(checker, n):
    rng = np.random.default_rng(50 + n)
    stages = int(math.log2(n))
    scale = 2.0 ** -(stages // 2)
    rows, inputs = [], []
    for trial in range(200):
        x = np.round(rng.normal(0, 64, (n, 2))).clip(-512, 511).astype(int) * 8
        inverse = trial % 2
        inputs.append((x[:, 0] + 1j * x[:, 1], inverse))
        rows.append(f"{inverse} " + " ".join(f"{a} {b}" for a, b in x))
    got = run_unit("fft", 1, rows, f"fft_{n}", extra=[f"nfft={n}"])
    got_float = run_unit("fft", 1, rows, f"fft_{n}_float", use_float=True, extra=[f"nfft={n}"])
    errors, errors_float = [], []
    for (x, inverse), row, row_f in zip(inputs, got, got_float):
        want = (np.fft.ifft(x) * n if inverse else np.fft.fft(x)) * scale
        y = np.array([float(v) for v in row]).reshape(-1, 2) @ [1, 1j]
        yf = np.array([float(v) for v in row_f]).reshape(-1, 2) @ [1, 1j]
        errors.append(np.abs(y - want))
        errors_float.append(np.max(np.abs(yf - want)))
    errors = np.concatenate(errors)
    expect = rounding_rms(stages)
    rms = math.sqrt(np.mean(errors ** 2))
    checker.check(f"fft {n} rms", rms < 2 * expect, f"RMS error {rms:.2f} LSB, rounding estimate {expect:.2f}")
    checker.check(f"fft {n} max", np.max(errors) < 8 * expect, f"max error {np.max(errors):.2f} LSB")
    checker.check(f"fft {n} float", max(errors_float) < 1e-6, f"float model within {max(errors_float):.1e}")


def qam_signal(rng, beats):
    """16QAM, RRC roll-off 0.2, 2 samples per symbol, RMS about 64 per part."""
    count = beats * SPC + 512
    syms = rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)
    up = np.zeros(2 * count, complex)
    up[0::2] = syms
    freq = np.fft.fftfreq(2 * count, d=0.5)
    mag = np.abs(freq)
    rrc = np.where(mag <= 0.4, 1.0, np.where(mag <= 0.6, np.sqrt(0.5 * (1 + np.cos(np.pi / BETA * (mag - 0.4)))), 0.0))
    spectrum = np.fft.fft(up) * rrc
    clean = np.fft.ifft(spectrum)
    gain = 64 / math.sqrt(np.mean(clean.real ** 2))
    return spectrum * gain, freq


def overlap_save_check(checker, n, span):
    rng = np.random.default_rng(60 + n + span)
    beats = 700
    spectrum, freq = qam_signal(rng, beats)
    dispersed = np.fft.ifft(spectrum * np.exp(1j * np.pi * span * freq ** 2 / (1 + BETA)))
    ideal = np.fft.ifft(spectrum)
    start = 256
    x = dispersed[start:start + beats * LANES]
    y = 0.8 * dispersed[start + 97:start + 97 + beats * LANES]
    # The first bank after reset is built from the cleared request, so the beats start once the
    # second bank, built from the span, is active.
    rows = ["0 0 0 %d " % (span * 8) + " ".join(["0 0"] * 2 * LANES)] * (2 * (n // 4 + 15) + 2)
    for b in range(beats):
        fields = [1, 0, 0, span * 8]
        for p, sig in enumerate((x, y)):
            for lane in range(LANES):
                v = sig[b * LANES + lane]
                fields += [int(np.clip(round(v.real), -512, 511)), int(np.clip(round(v.imag), -512, 511))]
        rows.append(" ".join(str(v) for v in fields))
        if b % 5 == 4:
            rows.append("0 0 0 %d " % (span * 8) + " ".join(["0 0"] * 2 * LANES))
    rows += ["0 0 0 %d " % (span * 8) + " ".join(["0 0"] * 2 * LANES)] * (8 * int(math.log2(n)) + 8)
    out = run_unit("cdc", 1, rows, f"cdc_{n}_{span}", extra=[f"nfft={n}"])
    got = [np.array([float(v) for v in r[6:]]).reshape(-1, 2) @ [1, 1j] for r in out if r[0] == "1"]
    history = n // LANES - 1
    delay = (n - LANES) // 2
    # output k is input beat (total beats - outputs) + k
    offset = beats - len(got)
    err = sig_power = 0.0
    compared = 0
    for k, beat in enumerate(got):
        b = offset + k
        if b < history + 40 or b > beats - 40:
            continue
        for lane in range(LANES):
            index = start + b * LANES + lane - delay
            want = ideal[index]
            err += abs(beat[lane] - want) ** 2
            sig_power += abs(want) ** 2
            compared += 1
    nmse = 10 * math.log10(err / sig_power) if compared and sig_power else 0.0
    checker.check(f"cdc n{n} span {span:+d}", compared > 0 and nmse < -25,
                  f"{len(got)} output beats, NMSE {nmse:.1f} dB against the undispersed signal delayed {delay}")


def clamp_check(checker, n):
    idle = " ".join(["0 0"] * 2 * LANES)
    rows = [f"0 0 0 2047 {idle}"] * 200 + [f"0 0 0 -2048 {idle}"] * 200
    rows += [f"1 0 0 -2048 " + " ".join(["8 -8"] * 2 * LANES)] * (n // LANES + 8 * int(math.log2(n)) + 8)
    out = run_unit("cdc", 1, rows, f"cdc_{n}_clamp", extra=[f"nfft={n}"])
    est = [(int(out[c][4]), int(out[c][5])) for c in (199, 399)]
    checker.check(f"cdc n{n} clamp", est == [(1023, 1), (-1023, 1)], f"cd_est and cd_done {est} for 2047 and -2048")

    # beats from the first clock, so the first bins meet the first bank built after reset
    rows = [f"1 0 0 0 " + " ".join(["8 -8"] * 2 * LANES)] * 120
    out = run_unit("cdc", 1, rows, f"cdc_{n}_bank", extra=[f"nfft={n}"])
    banks = [int(r[3]) for r in out if r[2] == "1"]
    checker.check(f"cdc n{n} first bank", banks[:1] == [1], f"first bins from bank {banks[:1]}")


def main():
    if sys.argv[1:] == ["fft"]:
        checker = Checker("model_fft")
        for n in (32, 128, 256):
            fft_checks(checker, n)
        return checker.finish()
    checker = Checker("model_cdc")
    for span in (0, 48, -48):
        overlap_save_check(checker, 128, span)
    overlap_save_check(checker, 32, 4)
    clamp_check(checker, 32)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
