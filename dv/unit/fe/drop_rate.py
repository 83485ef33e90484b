#!/usr/bin/env python3
"""False drop events of the FE on steady signals, measured through the model and from the statistics."""
import argparse
import os
import re
import subprocess
import sys

import numpy as np
from scipy.optimize import brentq
from scipy.stats import norm

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
ROLLOFF = 0.2
# the steady case of the fe test with its dispersion made a parameter
CHANNEL = ["--snr-db", "28", "--fo=-565e6", "--sop-angle", "45", "--pdl", "3", "--pdl-angle", "45", "--adc-rms", "32"]


def raised_cosine(t):
    """Autocorrelation of the RRC-shaped field at t symbols."""
    t = np.asarray(t, dtype=float)
    den = 1 - (2 * ROLLOFF * t) ** 2
    with np.errstate(divide="ignore", invalid="ignore"):
        taper = np.where(np.abs(den) < 1e-9, np.pi / 4, np.cos(np.pi * ROLLOFF * t) / den)
    return np.sinc(t) * taper


def gaussian_tail(symbols, weak, fraction=0.25):
    """P(window power < fraction of its mean) for Gaussian samples, 2 per symbol, by the saddle point.

    The window's power is a sum of exponentials weighted by the eigenvalues of the samples' covariance,
    once per polarization, the weaker polarization scaled by weak."""
    n = 2 * symbols
    lags = np.subtract.outer(np.arange(n), np.arange(n)) / 2.0
    eig = np.linalg.eigvalsh(raised_cosine(lags))
    eig = eig[eig > 1e-12]
    a = np.concatenate([eig, weak * eig])
    x = fraction * a.sum()
    t = brentq(lambda s: np.sum(a / (1 - a * s)) - x, -1e9, 0)
    k = -np.sum(np.log(1 - a * t))
    w = -np.sqrt(2 * (t * x - k))
    u = t * np.sqrt(np.sum(a ** 2 / (1 - a * t) ** 2))
    return norm.cdf(w) + norm.pdf(w) * (1 / w - 1 / u)


def dropout_found(rng, spc, symbols, offset):
    """Whether the chapter's drop rule fires on a dropout of Gaussian samples, with no low event."""
    lanes = 2 * spc
    window = max(1, 32 // spc)
    beats = 400
    codes = rng.normal(size=(4, beats * lanes)) * 32
    start = 200 * lanes + offset
    codes[:, start:start + 2 * symbols] = 0
    codes = np.clip(np.round(codes), -128, 127).astype(np.int64)
    power = np.minimum(65535, (codes.reshape(4, beats, lanes) ** 2).sum(axis=(0, 2)) >> int(np.log2(lanes)))
    meter = 0
    recent = [0] * (window - 1)
    for beat in range(beats):
        if 4 * (int(power[beat]) + sum(recent)) < window * meter:
            return beat >= 195
        meter = meter - (meter >> 3) + (int(power[beat]) >> 3)
        if window > 1:
            recent = recent[1:] + [int(power[beat])]
    return False


def shortest_dropout(spc):
    """The shortest dropout in symbols that is a drop at 8 offsets across a beat."""
    rng = np.random.default_rng(5)
    lanes = 2 * spc
    for symbols in range(4, 257, 4):
        if all(dropout_found(rng, spc, symbols, offset) for offset in range(0, lanes, max(1, lanes // 8))):
            return symbols
    return None


def measure(tool, vector, spc, skip):
    text = subprocess.run([tool, os.path.join(vector, "adc.txt"), str(spc), str(skip)], check=False,
                          capture_output=True, text=True)
    line = text.stdout.strip().splitlines()[-1] if text.stdout.strip() else ""
    match = re.match(r"spc \d+ window (\d+) beats (\d+) counted (\d+) one_beat (\d+) window_rule (\d+) model (\d+) "
                     r"suspect (\d+) runs (\d+)$", line)
    if text.returncode or not match:
        raise SystemExit(f"FAIL fe_drop_rate: {vector} at P={spc}: {line or text.stderr.strip()}")
    return [int(v) for v in match.groups()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=4194304)
    parser.add_argument("--mods", nargs="+", default=["qpsk", "16qam", "64qam"])
    parser.add_argument("--cds", nargs="+", type=float, default=[0.0, 48.0])
    parser.add_argument("--spcs", nargs="+", type=int, default=[4, 8, 16, 64])
    parser.add_argument("--out", default=os.path.join(os.environ.get("BUILD", "build"), "fe", "drop_rate"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    tool = os.path.join(args.out, "fe_drop_rate")
    subprocess.run(["g++", "-std=c++17", "-O2", "-Wall", "-Wextra", f"-I{ROOT}/model",
                    os.path.join(ROOT, "dv", "unit", "fe", "drop_rate.cc"), "-o", tool], check=True)

    # drop windows of 1 beat and of at least 32 symbols, Gaussian samples, polarizations 1 and 0.5
    print("Gaussian samples, 3 dB between the polarizations")
    for spc in args.spcs:
        window = max(1, 32 // spc)
        print(f"  P={spc:<3} one beat {gaussian_tail(spc, 0.5):.2e}  window of {window} beats "
              f"{gaussian_tail(spc * window, 0.5):.2e}")

    print("shortest dropout that is a drop at every offset: " +
          ", ".join(f"P={spc} {shortest_dropout(spc)} symbols" for spc in sorted(set(args.spcs + [32]))))

    for mod in args.mods:
        for cd in args.cds:
            seed = 101 + ["16qam", "qpsk", "64qam"].index(mod) + (3 if cd else 0)
            vector = os.path.join(args.out, f"{mod}_cd{cd:g}")
            if not os.path.exists(os.path.join(vector, "header.json")):
                subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod, "--cd", f"{cd:g}",
                                *CHANNEL, "--symbols", str(args.symbols), "--spc", "4", "--seed", str(seed),
                                "--out", vector], check=True, stdout=subprocess.DEVNULL)
            for spc in args.spcs:
                window, beats, counted, single, windowed, model, suspect, runs = measure(tool, vector, spc, 200)
                print(f"{mod:5} cd {cd:4g} P={spc:<3} beats {beats:8d}: one-beat drops {single:4d} ({single / beats:.1e} "
                      f"per beat), {window}-beat window drops {windowed} (model {model}), suspect beats after "
                      f"the first 200: {suspect} of {counted}")


if __name__ == "__main__":
    main()
