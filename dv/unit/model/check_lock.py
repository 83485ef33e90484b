#!/usr/bin/env python3
"""Model chain on the example channel: LOCKED within 2^19 symbols of LOS clearing, and with --llr the LLR BER."""
import argparse
import json
import os
import subprocess
import sys

from common import BUILD, SPC, Checker, main_guard, read_status

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
from acq_check import read_model_dump, read_truth, score  # noqa: E402

NFFT = 128
SPAN = 48
BUDGET = 1 << 19
MODS = {"qpsk": 0, "16qam": 1, "64qam": 2}

# the requirements' example channel, with P and the length set by the test
CHANNEL = ["--snr-at-ber", "2e-2", "--margin", "3", "--cd", str(SPAN), "--dgd", "2", "--sop-rate", "1e-5",
           "--fo", "2e9", "--linewidth", "200e3", "--ppm", "500", "--clip", "0.01", "--seed", "11"]


def run_one(checker, mod, superframes, check_llr, frm_checks):
    # each test has its own folder, because the tests that share a vector run side by side
    vec = os.path.join(BUILD, "model_test", checker.name, f"lock_{mod}_{superframes}")
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod] + CHANNEL +
                   ["--superframes", str(superframes), "--spc", str(SPC), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    run += "_checks" if frm_checks else ""
    model = subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run, "--nfft", str(NFFT),
                            "--mod", str(MODS[mod]), "--cd-span", str(8 * SPAN)] + (["--frm-checks"] if frm_checks else []),
                           check=True, stdout=subprocess.PIPE, text=True)
    slips = next((line.split("frm slips ")[1].split()[0] for line in model.stdout.splitlines() if "frm slips " in line), None)
    if slips is None:
        raise SystemExit(f"FAIL no slip count in the model's summary: {model.stdout.strip()}")
    counts = next((line.split("frm checks ")[1] for line in model.stdout.splitlines() if "frm checks " in line), None)
    if frm_checks and counts is None:
        raise SystemExit(f"FAIL no check counts in the model's summary: {model.stdout.strip()}")
    if counts:
        print(f"{mod} frm checks {counts}")

    clear, locked, states = read_status(run)
    limit = None if clear is None else clear + BUDGET // SPC
    symbols = None if locked is None or clear is None else (locked - clear) * SPC
    checker.check(f"{mod} locked", locked is not None and locked <= limit,
                  f"LOS clear at clock {clear}, LOCKED at {locked} ({symbols} symbols after LOS clear), "
                  f"limit {limit}, {len(states)} state changes, last state {states[-1] if states else None}")
    if locked is None or not check_llr:
        return

    with open(os.path.join(vec, "header.json")) as handle:
        header = json.load(handle)
    slot_bits = 2 * header["bits_per_dim"]
    position, kind, labels = read_truth(os.path.join(vec, "truth.txt"), slot_bits)
    start, erased, llr = read_model_dump(os.path.join(run, "llr.txt"), SPC)
    result = score(start, erased, llr, SPC, position, kind, labels, slot_bits)
    exits = sum(1 for a, b in zip(states, states[1:]) if a == 9 and b != 9)
    checker.check(f"{mod} llr", result["payload_bits"] > 0 and result["ber"] <= 2e-2 and result["unaligned"] == 0,
                  f"{result['payload_bits']} payload bits unerased, BER {result['ber']:.3e} "
                  f"(theory 2e-2 at 3 dB less SNR), wrong at full magnitude {result['wrong_full']}, "
                  f"unerased without alignment {result['unaligned']}, LOCKED left {exits} times, "
                  f"FRM checks {'on' if frm_checks else 'off'}, slips confirmed {slips}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam")
    parser.add_argument("--superframes", type=int, default=20)
    parser.add_argument("--llr", action="store_true", help="also score the LLRs against truth.txt")
    parser.add_argument("--name", default="model_lock")
    parser.add_argument("--frm-checks", action="store_true", help="run the FRM known-symbol checks and slip correction")
    args = parser.parse_args()
    checker = Checker(args.name)
    for mod in args.mods.split(","):
        run_one(checker, mod, args.superframes, args.llr, args.frm_checks)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
