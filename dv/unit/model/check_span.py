#!/usr/bin/env python3
"""Model chain on the channel of llr_span_16qam, on longer vectors of other seeds, under the LLR rule."""
import argparse
import os
import shlex
import subprocess
import sys

import numpy as np

from common import BUILD, SPC, Checker, Truth, llr_rule, read_llr, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

NFFT = 32
CASE = os.path.join(ROOT, "dv", "tests", "cases", "llr_span_16qam.chan")
# the registers of the top-level case: blind 16QAM, dwells of 256, span 64, tributary skew
MODEL_ARGS = ["--mod", "1", "--rde-dwell", "256", "--dd-dwell", "256", "--cd-span", "64",
              "--skew", "8", "8", "7", "-3"]
POWER_WINDOW = 128


def case_args():
    """The case's chan.py arguments without its length and seed."""
    words = []
    with open(CASE) as handle:
        for line in handle:
            if not line.startswith("#"):
                words += shlex.split(line)
    kept = []
    skip = False
    for word in words:
        if skip:
            skip = False
        elif word in ("--superframes", "--seed"):
            skip = True
        else:
            kept.append(word)
    return kept


def meq_power(run):
    """Mean |y|^2 per symbol of each polarization over windows of POWER_WINDOW MEQ beats, with their first clock."""
    clocks, power = [], []
    lanes = 2 * SPC
    with open(os.path.join(run, "meq.txt")) as handle:
        for line in handle:
            fields = line.split()
            if line.startswith("#") or len(fields) < 4 or fields[1] != "1":
                continue
            word = int(fields[3], 16)
            parts = np.array([(word >> (20 * k)) & 0xFFFFF for k in range(lanes)], dtype=np.int64)
            re = parts & 0x3FF
            im = parts >> 10
            re = np.where(re >= 512, re - 1024, re)
            im = np.where(im >= 512, im - 1024, im)
            energy = re * re + im * im
            clocks.append(int(fields[0]))
            power.append([energy[:SPC].mean(), energy[SPC:].mean()])
    power = np.array(power)
    count = len(power) // POWER_WINDOW
    means = power[:count * POWER_WINDOW].reshape(count, POWER_WINDOW, 2).mean(axis=1)
    return np.array(clocks[::POWER_WINDOW][:count]), means


def run_model(vec, run, use_float=False):
    command = [os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(NFFT)] + \
        MODEL_ARGS + (["--float"] if use_float else [])
    return subprocess.run(command, check=True, capture_output=True, text=True).stdout


def run_seed(checker, seed, superframes):
    vec = os.path.join(BUILD, "model_test", checker.name, f"span_s{seed}_{superframes}")
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + case_args() +
                   ["--superframes", str(superframes), "--seed", str(seed), "--spc", str(SPC), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    print(f"seed {seed} model: {run_model(vec, run).strip()}")
    _, locked, states = read_status(run)
    checker.check(f"seed{seed}_locked", locked is not None,
                  f"LOCKED at clock {locked}, states visited {states}")
    if locked is None:
        return

    clocks, power = meq_power(run)
    after = power[clocks > locked]
    if len(after):
        low = int(np.argmin(after.min(axis=1)))
        print(f"seed {seed} MEQ output power in LOCKED: lowest {after[low].min():.0f} at clock "
              f"{clocks[clocks > locked][low]}, median {np.median(after):.0f}")

    truth = Truth(vec)
    result = truth.score(read_llr(run, SPC))
    run_model(vec, run + "_float", use_float=True)
    bound = truth.score(read_llr(run + "_float", SPC), slips=False)
    rule = llr_rule(result, bound)
    checker.check(f"seed{seed}_llr_confident", rule["confident"],
                  f"{result['wrong_full']} unerased LLRs wrong at full magnitude of {result['saturated']} "
                  f"(X {result['pol_wrong_full'][0]}, Y {result['pol_wrong_full'][1]}), limit {rule['limit']} "
                  f"(Poisson mean {rule['mean']:.3g}), BER {result['ber']:.3e} on {result['payload_bits']} "
                  "payload bits")
    checker.check(f"seed{seed}_llr_float", rule["float"],
                  f"{result['wrong_full']} unerased LLRs wrong at full magnitude, floating-point model "
                  f"{bound['wrong_full']}")
    checker.check(f"seed{seed}_llr_slip", result["slip_wrong"] == 0 and result["unaligned"] == 0,
                  f"{result['slip_wrong']} wrong signs on slipped or misaligned symbols, "
                  f"{result['unaligned']} unerased symbols without alignment")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="10,18,21")
    parser.add_argument("--superframes", type=int, default=16)
    args = parser.parse_args()
    if SPC != 8:
        print(f"FAIL model_span: the case is defined at P=8, run at P={SPC}")
        return 1
    checker = Checker("model_span")
    for seed in (int(s) for s in args.seeds.split(",")):
        run_seed(checker, seed, args.superframes)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
