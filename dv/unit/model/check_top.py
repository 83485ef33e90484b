#!/usr/bin/env python3
"""Standalone model and DPI entry on a channel vector in IDLE: streams agree, fixed tracks float."""
import os
import subprocess
import sys

import numpy as np

from common import BUILD, SPC, Checker, main_guard

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
NFFT = 128
SPAN = 48


def parse_hex_dump(path, lanes):
    rows = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            clock, valid, suspect, bus = line.split()
            value = int(bus, 16)
            words = [(value >> (10 * k)) & 0x3FF for k in range(4 * lanes)]
            words = [w - 1024 if w >= 512 else w for w in words]
            rows[int(clock)] = np.array(words[0::2]) + 1j * np.array(words[1::2])
    return rows


def parse_float_dump(path):
    rows = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            values = np.array([float(v) for v in fields[3:]])
            rows[int(fields[0])] = values[0::2] + 1j * values[1::2]
    return rows


def main():
    checker = Checker("model_top")
    lanes = 2 * SPC
    vec = os.path.join(BUILD, "model_test", "top_vec")
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", "16qam", "--snr-at-ber", "2e-2",
                    "--margin", "3", "--cd", str(SPAN), "--dgd", "1", "--ppm", "200", "--clip", "0.01",
                    "--gap-prob", "0.05", "--symbols", "16384", "--spc", str(SPC), "--seed", "3", "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    model = os.path.join(BUILD, "model", "dvk_model")
    fixed_dir, float_dir = vec + "_fixed", vec + "_float"
    # without firmware the block stays in IDLE, so the FE and CDC run alone with a span of 0
    common = ["--vec", vec, "--nfft", str(NFFT), "--no-firmware"]
    subprocess.run([model, *common, "--out", fixed_dir], check=True, stdout=subprocess.DEVNULL)
    subprocess.run([model, *common, "--out", float_dir, "--float"], check=True, stdout=subprocess.DEVNULL)

    for stream in ("fe", "cdc"):
        fixed = parse_hex_dump(os.path.join(fixed_dir, f"{stream}.txt"), lanes)
        floating = parse_float_dump(os.path.join(float_dir, f"{stream}.txt"))
        same_clocks = sorted(fixed) == sorted(floating) and len(fixed) > 1000
        keys = sorted(fixed)[len(fixed) // 2:]
        a = np.concatenate([fixed[k] for k in keys])
        b = np.concatenate([floating[k] for k in keys])
        diff = np.sqrt(np.mean(np.abs(a - b) ** 2))
        level = np.sqrt(np.mean(np.abs(a) ** 2) / 2)
        checker.check(f"top {stream} float", same_clocks and diff < 2.0,
                      f"{len(fixed)} beats, fixed against float RMS {diff:.2f} LSB, level {level:.1f} RMS per part")

    # DPI entry gives the same streams as the standalone tool
    dpi = subprocess.run([os.path.join(BUILD, "model", "dpi_check"), os.path.join(vec, "adc.txt"), str(SPC), str(NFFT),
                          str(8 * SPAN)], check=True, capture_output=True, text=True).stdout.splitlines()
    for stream in ("fe", "cdc"):
        fixed = parse_hex_dump(os.path.join(fixed_dir, f"{stream}.txt"), lanes)
        got = {}
        for line in dpi:
            name, clock, *words = line.split()
            if name != stream:
                continue
            value = 0
            for k, w in enumerate(words):
                value |= int(w, 16) << (32 * k)
            parts = [(value >> (10 * k)) & 0x3FF for k in range(4 * lanes)]
            parts = [p - 1024 if p >= 512 else p for p in parts]
            got[int(clock)] = np.array(parts[0::2]) + 1j * np.array(parts[1::2])
        same = sorted(got) == sorted(fixed) and all(np.array_equal(got[k], fixed[k]) for k in fixed)
        checker.check(f"top dpi {stream}", same and len(got) > 0, f"{len(got)} DPI beats equal the standalone dump")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
