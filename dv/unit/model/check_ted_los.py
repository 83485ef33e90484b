#!/usr/bin/env python3
"""Loss of light for 300 beats during the first acquisition attempt: LOCKED within 2^19 symbols of its return."""
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from common import BUILD, OUT, Checker, main_guard

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
MODEL = os.path.join(BUILD, "model", "dvk_model")
BUDGET = 1 << 19
LOCKED = 9
DARK_BEATS = 300
# the example channel's impairments at QPSK's or 16QAM's BER-target SNR plus 3 dB, 1 % clipped
CHANNEL = ["--cd", "-0.36", "--dgd", "0.87", "--sop-rate", "1e-5", "--fo", "2e9", "--linewidth", "200e3",
           "--adc-rms", "49"]
SNR = {"qpsk": 9.25, "16qam": 15.71}
# P, N, modulation, ADC offset in ppm, ADC beat at which the light goes, seed
CASES = [
    (8, 32, "qpsk", 39.8, 1911, 13), (8, 32, "qpsk", 39.8, 1200, 2), (8, 32, "qpsk", 39.8, 2400, 3),
    (8, 32, "qpsk", 39.8, 3600, 4), (8, 32, "qpsk", 500, 1911, 1), (8, 32, "qpsk", 500, 1200, 5),
    (8, 32, "qpsk", 500, 2400, 6), (8, 32, "qpsk", 500, 3600, 7), (8, 32, "qpsk", 1000, 1911, 8),
    (8, 32, "qpsk", 0, 2000, 12), (8, 32, "16qam", 39.8, 2000, 9), (8, 32, "16qam", 500, 3000, 10),
    (8, 32, "16qam", 100, 1500, 11), (64, 256, "qpsk", 500, 1200, 21), (64, 256, "qpsk", 39.8, 1600, 22),
]


def run_case(case):
    spc, nfft, mod, ppm, dark, seed = case
    name = f"p{spc}_{mod}_{ppm}ppm_beat{dark}"
    vec = os.path.join(OUT, "ted_los", f"vec_{name}")
    run = os.path.join(OUT, "ted_los", f"run_{name}")
    # LOCKED must come within 2^19 symbols of the light's return, and the vector ends after that
    symbols = (dark + DARK_BEATS) * spc + BUDGET + 8192
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod, "--snr-db", str(SNR[mod])] +
                   CHANNEL + ["--ppm", str(ppm), "--los", f"{dark * spc}:{DARK_BEATS * spc}", "--symbols", str(symbols),
                              "--spc", str(spc), "--seed", str(seed), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run([MODEL, "--vec", vec, "--out", run, "--nfft", str(nfft), "--mod", "0" if mod == "qpsk" else "1",
                    "--rde-dwell", "256", "--dd-dwell", "256", "--cd-span", "-3"], check=True, stdout=subprocess.DEVNULL)
    states = []
    with open(os.path.join(run, "status.txt")) as handle:
        for line in handle:
            if not line.startswith("#"):
                clock, state = (int(v) for v in line.split()[:2])
                if not states or states[-1][1] != state:
                    states.append((clock, state))
    # the model's clock is the ADC beat, with a valid beat in every clock
    back = dark + DARK_BEATS
    locked = next((clock for clock, state in states if state == LOCKED and clock > back), None)
    for name_ in os.listdir(run):
        if name_ != "status.txt":
            os.remove(os.path.join(run, name_))
    os.remove(os.path.join(vec, "adc.txt"))
    return name, back, locked, states


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    checker = Checker("model_ted_los")
    with ThreadPoolExecutor(args.jobs) as pool:
        for case, (name, back, locked, states) in zip(CASES, pool.map(run_case, CASES)):
            spc = case[0]
            after = None if locked is None else (locked - back) * spc
            walk = " ".join(f"{state}@{clock}" for clock, state in states)
            checker.check(name, after is not None and after <= BUDGET,
                          f"light back at beat {back}, LOCKED at clock {locked} "
                          f"({'never' if after is None else f'{after} symbols'} after, budget {BUDGET}); states {walk}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
