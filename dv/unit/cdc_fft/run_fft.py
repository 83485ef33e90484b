#!/usr/bin/env python3
"""Stimulus and checker for the cdc_fft test."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cdc_fixed as fx  # noqa: E402

FRAMES = 256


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
            handle.write("\n".join(fx.pack_words(fwd_re, fwd_im, fx.DATA_W)) + "\n")
        with open(os.path.join(args.dir, "inv_in.hex"), "w") as handle:
            handle.write("\n".join(fx.pack_words(inv_re, inv_im, fx.DATA_W)) + "\n")
        return 0

    path = os.path.join(args.dir, "fft_out.txt")
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if len(lines) != FRAMES:
        print(f"FAIL cdc_fft N={n_pts}: {len(lines)} output frames, expected {FRAMES}")
        return 1
    rtl = {}
    for name, col in (("fwd", 0), ("inv", 1)):
        parts = [fx.unpack_words(line[col], n_pts, fx.DATA_W) for line in lines]
        rtl[name] = (np.array([p[0] for p in parts]), np.array([p[1] for p in parts]))

    ok = True
    for name, (in_re, in_im), inverse in (("fft", (fwd_re, fwd_im), False),
                                          ("ifft", (inv_re, inv_im), True)):
        key = "inv" if inverse else "fwd"
        clipped = np.zeros(FRAMES, dtype=bool)
        exp_re, exp_im = fx.fft_fixed(in_re, in_im, inverse, clipped)
        mismatch = int(np.sum((exp_re != rtl[key][0]) | (exp_im != rtl[key][1])))
        # floating point, frames that do not saturate
        x = in_re + 1j * in_im
        ref = (np.fft.ifft(x, axis=1) * n_pts if inverse else np.fft.fft(x, axis=1)) * fx.fft_scale(n_pts)
        unsat = ~clipped
        unsat[:5] = False
        got = rtl[key][0] + 1j * rtl[key][1]
        err = got[unsat] - ref[unsat]
        max_err = float(np.max(np.maximum(np.abs(err.real), np.abs(err.imag))))
        rms_err = float(np.sqrt(np.mean(np.abs(err) ** 2)))
        sig = float(np.sqrt(np.mean(np.abs(ref[unsat]) ** 2)))
        bound = float_bound(n_pts, float(np.max(np.abs(ref[unsat]))))
        snr = 20 * np.log10(sig / rms_err) if rms_err > 0 else float("inf")
        print(f"cdc_fft N={n_pts} {name}: frames with saturation {int(np.sum(clipped))}")
        print(f"cdc_fft N={n_pts} {name}: bit-exact mismatches {mismatch} of {FRAMES * n_pts} bins; "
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
