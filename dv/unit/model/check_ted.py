#!/usr/bin/env python3
"""TED model: timing error against a known sampling delay, tone metric against float, words and lock."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

N = 128
LANES = 2 * SPC
V = math.ceil(math.log2(2 * max(2, N // 32) + 1))
IDLE, TIMING, EQ_DD = 0, 3, 8
UNIT = 1 << 15


def frames(rng, beats, delay, level=64):
    """Bins of overlap-save frames of an RRC QPSK signal at 2 samples per symbol, delayed by delay samples."""
    count = (beats + 8) * LANES
    freq = np.fft.fftfreq(count, d=0.5)
    mag = np.abs(freq)
    rrc = np.where(mag <= 0.4, 1.0, np.where(mag <= 0.6, np.sqrt(0.5 * (1 + np.cos(np.pi / 0.2 * (mag - 0.4)))), 0.0))
    pols = []
    for _ in range(2):
        up = np.zeros(count, complex)
        up[0::2] = rng.choice([-1, 1], count // 2) + 1j * rng.choice([-1, 1], count // 2)
        x = np.fft.ifft(np.fft.fft(up) * rrc * np.exp(-2j * np.pi * freq / 2 * delay))
        pols.append(x * level / np.sqrt(np.mean(x.real ** 2)))
    out = []
    for b in range(beats):
        # bins at the CDC's scale: DFT of the frame in input LSB times 2^-floor(L/2)
        out.append([np.round(np.fft.fft(p[b * LANES:b * LANES + N]) / 2 ** (int(math.log2(N)) // 2)) for p in pols])
    return out


def row(valid, state, threshold, bins=None):
    fields = [valid, 0, 0, state, threshold]
    if bins is None:
        fields += [0] * 4 * N
    else:
        for pol in range(2):
            for v in bins[pol]:
                fields += [int(v.real), int(v.imag)]
    return " ".join(str(v) for v in fields)


def main():
    checker = Checker("model_ted")
    rng = np.random.default_rng(110)
    results = {}
    for delay, level in ((0.0, 64), (0.125, 64), (0.25, 64), ("low", 16)):
        beats = frames(rng, 300, 0.0 if delay == "low" else delay, level)
        rows = [row(1, IDLE, 65535, b) for b in beats] + [row(0, IDLE, 65535)] * (V + 45)
        out = run_unit("ted", 1, rows, f"ted_{delay}", extra=[f"nfft={N}"])
        metrics = [int(r[4]) for r in out if r[3] == "1"]
        words = [(c, int(r[1]), int(r[2])) for c, r in enumerate(out) if r[0] == "1"]
        angles = [int(r[8]) for r in out if len(r) > 8]
        results[delay] = (metrics, words, beats, angles)

    metrics, words, beats, _ = results[0.0]
    checker.check("ted words", [c for c, _, _ in words] == [k + 2 for k in range(300)] and
                  all(m == 0 and s == 0 for _, m, s in words), "one word per beat at +2 clocks, mu 0 and step 0 in IDLE")
    checker.check("ted metric latency", len(metrics) == 300, f"{len(metrics)} metrics for 300 beats")

    # a delay of tau samples turns the determinant by tau turns (2^16 per turn)
    def circular_mean(angles):
        return np.angle(np.mean(np.exp(2j * np.pi * np.array(angles) / 65536))) / (2 * np.pi) * 65536
    base = circular_mean(results[0.0][3])
    for delay in (0.125, 0.25):
        moved = ((circular_mean(results[delay][3]) - base + 32768) % 65536) - 32768
        checker.check(f"ted phase {delay}", abs(abs(moved) - delay * 65536) < 0.03 * delay * 65536,
                      f"detector angle moves {moved:.0f} for a delay of {delay} sample ({delay * 65536:.0f})")

    # tone metric against min(65535, sqrt(1.6468 |det|)) of the float matrix, at the FE level and lower
    w = max(2, N // 32)
    for name in (0.0, "low"):
        worst, saturated = 0.0, 0
        for k in range(50, 90):
            x, y = results[name][2][k]
            pairs = [((N // 4 + d) % N, (N // 4 + d + N // 2) % N) for d in range(-w, w + 1)]
            j = [[sum(p[a] * np.conj(q[b]) for a, b in pairs) for q in (x, y)] for p in (x, y)]
            det = j[0][0] * j[1][1] - j[0][1] * j[1][0]
            ideal = min(65535.0, math.sqrt(1.6468 * abs(det)) / 256)
            saturated += ideal == 65535.0
            # CORDIC gain error and the final floor of one LSB
            worst = max(worst, abs(results[name][0][k] - ideal) / (0.03 * ideal + 1))
        label = "RMS 64" if name == 0.0 else "RMS 16"
        typical = int(np.median(results[name][0]))
        checker.check(f"ted metric {label}", worst <= 1.0 and saturated == 0,
                      f"metric at {100 * worst:.0f} % of its bound (3 % + 1 LSB) from sqrt(1.6468 |det|) / 256, "
                      f"median {typical}, {saturated} of 40 saturated")

    # lock on the 64th metric above threshold, and NCO words that follow the resampler rule
    beats = frames(rng, 400, 0.3)
    threshold = int(np.median(results[0.0][0]) / 2)
    rows = [row(1, TIMING, threshold, b) for b in beats] + [row(0, TIMING, threshold)] * (V + 45)
    out = run_unit("ted", 1, rows, "ted_lock", extra=[f"nfft={N}"])
    lock = next((c for c, r in enumerate(out) if r[6] == "1"), None)
    checker.check("ted lock", lock == 63 + V + 41, f"tim_lock from clock {lock}, expected {63 + V + 41}")
    words = [(int(r[1]), int(r[2])) for r in out if r[0] == "1"]
    rule_errors = 0
    for (mu, step), (mu_next, _) in zip(words, words[1:]):
        q = [mu + ((j * step) >> 6) for j in range(LANES + 2)]
        count = next(j for j in range(LANES + 2) if j * UNIT + q[j] >= LANES * UNIT)
        if mu_next != q[count] - (LANES - count) * UNIT or not 0 <= mu_next < 2 * UNIT:
            rule_errors += 1
    steps = sorted({s for _, s in words})
    checker.check("ted nco", rule_errors == 0 and len(steps) > 1,
                  f"{rule_errors} words off the resampler rule, step from {steps[0]} to {steps[-1]}")

    # first loop step in each gear, from the filter of the chapter and the first beat's detector angle
    beats = frames(rng, 80, 0.3)
    shift = int(math.log2(LANES))
    first = V + 28
    for state, gear in ((TIMING, 0), (EQ_DD, 2)):
        out = run_unit("ted", 1, [row(1, state, 65535, b) for b in beats], f"ted_gear{gear}", extra=[f"nfft={N}"])
        error = ((-int(out[0][8]) + 32768) % 65536) - 32768
        # the slow gear drops a difference from the cleared last error beyond an eighth of a turn
        diff = error if gear == 0 or abs(error) <= 8192 else 0
        integ = ((error << 13) >> (shift + 13 + gear)) + ((diff << 13) >> (16 + gear))
        step = (integ >> 8) + ((error << 5) >> (shift + 5 + gear))
        got = [int(out[c][2]) for c in (first - 1, first)]
        checker.check(f"ted gear {gear}", got == [0, step] and step != 0,
                      f"steps {got} at clocks {first - 1} and {first}, expected [0, {step}] from error {error}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
