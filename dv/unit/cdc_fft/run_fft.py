#!/usr/bin/env python3
"""Stimulus and checker for the cdc_fft test, with expected bins from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

FRAMES = 256
DATA_W = 15


def fft_scale(n_pts):
    return 2.0 ** -((n_pts.bit_length() - 1) // 2)


def pack_words(re, im, width):
    """Pack (frames, N) parts into hex lines, word k = {im, re} at bits k*2w."""
    mask = (1 << width) - 1
    lines = []
    for row_re, row_im in zip(re, im):
        value = 0
        for k in range(len(row_re) - 1, -1, -1):
            value = (value << (2 * width)) | ((int(row_im[k]) & mask) << width) | (int(row_re[k]) & mask)
        lines.append(format(value, "x"))
    return lines


def unpack_words(line, count, width):
    value = int(line, 16)
    mask = (1 << width) - 1
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for k in range(count):
        word = value >> (k * 2 * width)
        r = word & mask
        i = (word >> width) & mask
        re[k] = r - (1 << width) if r >> (width - 1) else r
        im[k] = i - (1 << width) if i >> (width - 1) else i
    return re, im


def model_fft(in_re, in_im, inverse, n_pts, work):
    lines = [f"{int(inverse)} " + " ".join(f"{int(a)} {int(b)}" for a, b in zip(row_re, row_im))
             for row_re, row_im in zip(in_re, in_im)]
    rows = refmodel.run("fft", 8, 0, lines, [f"nfft={n_pts}"], work)
    values = np.array([[int(v) for v in row] for row in rows], dtype=np.int64)
    return values[:, 0::2], values[:, 1::2]


def saturating_frames(in_re, in_im, inverse, n_pts):
    """Frames whose radix-2 DIF stages, scaled by 1/2 every second stage, come within 2 LSB of full
    scale in floating point. They are left out of the floating-point comparison."""
    x = (in_re + 1j * in_im).astype(complex)
    log_n = n_pts.bit_length() - 1
    limit = (1 << (DATA_W - 1)) - 2
    hit = np.zeros(x.shape[0], dtype=bool)
    for stage in range(log_n):
        half = n_pts >> (stage + 1)
        n = np.arange(n_pts // 2)
        pos = n % half
        top = (n // half) * 2 * half + pos
        bot = top + half
        sign = 1 if inverse else -1
        w = np.exp(sign * 2j * np.pi * (pos << stage) / n_pts)
        a, b = x[:, top], x[:, bot]
        scale = 0.5 if stage % 2 else 1.0
        x = x.copy()
        x[:, top] = (a + b) * scale
        x[:, bot] = (a - b) * w * scale
        hit |= np.any((np.abs(x.real) > limit) | (np.abs(x.imag) > limit), axis=1)
    return hit


def stimulus(n_pts, seed):
    rng = np.random.default_rng(seed)
    re = np.zeros((FRAMES, n_pts), dtype=np.int64)
    im = np.zeros((FRAMES, n_pts), dtype=np.int64)
    # random 10-bit samples at several levels, as the unit presents them
    for f in range(FRAMES):
        level = [16, 64, 128, 256][f % 4]
        re[f] = np.clip(np.round(rng.normal(0, level, n_pts)), -512, 511)
        im[f] = np.clip(np.round(rng.normal(0, level, n_pts)), -512, 511)
    # impulses, a tone and full-scale frames that saturate
    re[0], im[0] = 0, 0
    re[0, 0] = 511
    re[1], im[1] = 0, 0
    im[1, n_pts - 1] = -512
    tone = np.exp(2j * np.pi * 3 * np.arange(n_pts) / n_pts) * 500
    re[2], im[2] = np.round(tone.real), np.round(tone.imag)
    re[3], im[3] = 511, -512
    re[4] = rng.choice([-512, 511], n_pts)
    im[4] = rng.choice([-512, 511], n_pts)
    fwd_re, fwd_im = re * 8, im * 8
    # IFFT input: bins of the levels seen after the bank multiply
    inv_re = np.clip(np.round(rng.normal(0, 700, (FRAMES, n_pts))), -16384, 16383).astype(np.int64)
    inv_im = np.clip(np.round(rng.normal(0, 700, (FRAMES, n_pts))), -16384, 16383).astype(np.int64)
    inv_re[0], inv_im[0] = 0, 0
    inv_re[0, 5] = 16383
    inv_re[1], inv_im[1] = 16383, -16384
    return fwd_re, fwd_im, inv_re, inv_im


def float_bound(n_pts, peak):
    """Worst-case rounding error of one output part, in output LSBs."""
    log_n = n_pts.bit_length() - 1
    bound = 0.0
    for stage in range(log_n):
        later = range(stage + 1, log_n)
        gain = 1.0
        for s in later:
            gain *= 2.0 / (2 ** (s % 2))
        bound += 0.5 * np.sqrt(2) * gain
    # twiddle rounding, 0.5 LSB of 16384 per part on each of L multiplies
    bound += log_n * np.sqrt(2) * 0.5 / 16384 * peak
    return bound


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["gen", "check"])
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    n_pts = args.nfft
    fwd_re, fwd_im, inv_re, inv_im = stimulus(n_pts, args.seed)

    if args.mode == "gen":
        with open(os.path.join(args.dir, "fwd_in.hex"), "w") as handle:
            handle.write("\n".join(pack_words(fwd_re, fwd_im, DATA_W)) + "\n")
        with open(os.path.join(args.dir, "inv_in.hex"), "w") as handle:
            handle.write("\n".join(pack_words(inv_re, inv_im, DATA_W)) + "\n")
        return 0

    path = os.path.join(args.dir, "fft_out.txt")
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if len(lines) != FRAMES:
        print(f"FAIL cdc_fft N={n_pts}: {len(lines)} output frames, expected {FRAMES}")
        return 1
    rtl = {}
    for name, col in (("fwd", 0), ("inv", 1)):
        parts = [unpack_words(line[col], n_pts, DATA_W) for line in lines]
        rtl[name] = (np.array([p[0] for p in parts]), np.array([p[1] for p in parts]))

    ok = True
    for name, (in_re, in_im), inverse in (("fft", (fwd_re, fwd_im), False),
                                          ("ifft", (inv_re, inv_im), True)):
        key = "inv" if inverse else "fwd"
        clipped = saturating_frames(in_re, in_im, inverse, n_pts)
        exp_re, exp_im = model_fft(in_re, in_im, inverse, n_pts, args.dir)
        mismatch = int(np.sum((exp_re != rtl[key][0]) | (exp_im != rtl[key][1])))
        # floating point, frames that do not saturate
        x = in_re + 1j * in_im
        ref = (np.fft.ifft(x, axis=1) * n_pts if inverse else np.fft.fft(x, axis=1)) * fft_scale(n_pts)
        unsat = ~clipped
        unsat[:5] = False
        got = rtl[key][0] + 1j * rtl[key][1]
        err = got[unsat] - ref[unsat]
        max_err = float(np.max(np.maximum(np.abs(err.real), np.abs(err.imag))))
        rms_err = float(np.sqrt(np.mean(np.abs(err) ** 2)))
        sig = float(np.sqrt(np.mean(np.abs(ref[unsat]) ** 2)))
        bound = float_bound(n_pts, float(np.max(np.abs(ref[unsat]))))
        snr = 20 * np.log10(sig / rms_err) if rms_err > 0 else float("inf")
        print(f"cdc_fft N={n_pts} {name}: frames near saturation {int(np.sum(clipped))}")
        print(f"cdc_fft N={n_pts} {name}: mismatches with the reference model {mismatch} of {FRAMES * n_pts} bins; "
              f"float check on {int(np.sum(unsat))} frames: max error {max_err:.2f} LSB "
              f"(bound {bound:.2f}), rms {rms_err:.3f} LSB, SQNR {snr:.1f} dB")
        if mismatch or max_err > bound or int(np.sum(unsat)) < FRAMES // 2:
            ok = False
    if ok:
        print(f"PASS cdc_fft N={n_pts}")
        return 0
    print(f"FAIL cdc_fft N={n_pts}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
