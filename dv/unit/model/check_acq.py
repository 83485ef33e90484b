#!/usr/bin/env python3
"""Whole model chain on a channel vector: LOCKED within 2^19 symbols of loss of signal clearing."""
import os
import subprocess
import sys

from common import BUILD, SPC, Checker, main_guard, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
NFFT = 128
SPAN = 16
BUDGET = 1 << 19


def main():
    checker = Checker("model_acq")
    vec = os.path.join(BUILD, "model_test", "acq_vec")
    symbols = BUDGET + 16384
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", "16qam", "--snr-at-ber", "2e-2",
                    "--margin", "3", "--cd", str(SPAN), "--ppm", "100", "--symbols", str(symbols), "--spc", str(SPC),
                    "--seed", "4", "--out", vec], check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(NFFT),
                    "--mod", "1", "--cd-span", str(8 * SPAN)], check=True)
    clear, locked, states = read_status(run)
    limit = None if clear is None else clear + BUDGET // SPC
    checker.check("acq locked", locked is not None and locked <= limit,
                  f"LOS clear at clock {clear}, LOCKED at {locked}, limit {limit}, states visited {states}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
