#!/usr/bin/env python3
"""A channel case on several seeds through the bit-exact model: LOCKED within the budget, and kept."""
import argparse
import os
import subprocess
import sys

BUDGET = 1 << 19
LOCKED = 9
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "model"))
from common import Checker, read_status  # noqa: E402


def read_case(path):
    words = []
    with open(path) as handle:
        for line in handle:
            if not line.lstrip().startswith("#"):
                words += line.split()
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, help="chan.py arguments, dv/tests/cases/<case>.chan")
    parser.add_argument("--seeds", required=True, help="comma-separated seeds")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--model", required=True, help="standalone model tool")
    parser.add_argument("--out", required=True, help="folder for the vectors and runs")
    parser.add_argument("--superframes", type=int, default=None, help="length in place of the case's own")
    parser.add_argument("--stay-locked", action="store_true", help="LOCKED, once reached, kept to the end")
    parser.add_argument("--keep-vectors", action="store_true", help="keep the ADC files and the model's dumps")
    parser.add_argument("model_args", nargs=argparse.REMAINDER, help="after --, options of the model tool")
    args = parser.parse_args()
    model_args = [a for a in args.model_args if a != "--"]
    case = read_case(args.case)
    if args.superframes is not None:
        case[case.index("--superframes") + 1] = str(args.superframes)
    mod = ["qpsk", "16qam", "64qam"].index(case[case.index("--mod") + 1])
    budget = BUDGET // args.spc

    late, left = [], []
    for seed in args.seeds.split(","):
        vec = os.path.join(args.out, f"vec_s{seed}")
        run = os.path.join(args.out, f"run_s{seed}")
        subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + case +
                       ["--seed", seed, "--spc", str(args.spc), "--out", vec], check=True, stdout=subprocess.DEVNULL)
        summary = subprocess.run([args.model, "--vec", vec, "--out", run, "--nfft", str(args.nfft), "--mod", str(mod)] +
                                 model_args, check=True, stdout=subprocess.PIPE, text=True).stdout.strip()
        clear, locked, states = read_status(run)
        exits = sum(1 for a, b in zip(states, states[1:]) if a == LOCKED and b != LOCKED)
        after = None if locked is None or clear is None else locked - clear
        print(f"seed {seed}: LOS clear at clock {clear}, LOCKED at {locked} ({after} clocks after, budget {budget}), "
              f"LOCKED left {exits} times, states {' '.join(map(str, states))}; {summary}")
        if after is None or after > budget:
            late.append(f"{seed} ({'never' if after is None else after})")
        if args.stay_locked and locked is not None and (exits or states[-1] != LOCKED):
            left.append(f"{seed} ({exits} exits, state {states[-1]} at the end)")
        # the vector and the stream dumps take about 100 MB a seed
        if not args.keep_vectors:
            os.remove(os.path.join(vec, "adc.txt"))
            for name in os.listdir(run):
                if name != "status.txt":
                    os.remove(os.path.join(run, name))

    checker = Checker("seed_sweep")
    checker.check("lock_budget", not late, f"LOCKED within {budget} clocks (2^19 symbols) of LOS clearing, late on seeds "
                  f"{', '.join(late) or 'none'}")
    if args.stay_locked:
        checker.check("lock_kept", not left, f"LOCKED kept to the end, not on seeds {', '.join(left) or 'none'}")
    return checker.finish()

if __name__ == "__main__":
    sys.exit(main())
