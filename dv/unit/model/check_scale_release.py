#!/usr/bin/env python3
"""LLR release and confidence of 64QAM at 34 dB under scale disturbances, from the first sync and after an ADC gain step."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

import numpy as np

from common import BUILD, Checker, Truth, llr_rule, main_guard, read_llr, read_status
from check_lock import CHANNEL, MODS, ROOT

sys.path.insert(0, os.path.join(ROOT, "model"))
from chan import SF_LEN  # noqa: E402

SNR_DB = 34
BUDGET = 1 << 19
STEP_AT = 200_000
# room after the budget for the FRM's hold and the DMP's superframe
TAIL = 2 * SF_LEN
# A lasting scale error keeps the DMP's count of a polarization under 64 for a superframe only when
# the scale check erases about a superframe of its slots, so fewer count as not reaching the case.
PROVOKED_SLOTS = 256

# The example channel at 34 dB, where the scale check's bound is about 4.2 %, is meant to put the
# known symbols off scale from the first sync. The CPR's input gain follows the power to the
# modulation's target plus the DMP's noise word, so only a bias of the corner points, such as the
# ADC clipping of the training word, can hold them off scale for long.
EXAMPLE = [item for pair in zip(CHANNEL[0::2], CHANNEL[1::2]) if pair[0] not in ("--snr-at-ber", "--margin")
           for item in pair]

# A gain step at the ADC in LOCKED, held to the end of the vector. The FE's AGC follows it within
# about 2,048 symbols and the DD loop sooner, while the CPR's gain moves only once per 16,384-symbol
# block. The larger step is meant to hold the slicer off scale until the CPR's next block. With 1 %
# clipping it also raises the clipping to about 6 %, where the training words trip the FE's burst
# rule, and with the ADC at 32 codes RMS it changes the gain alone.
CASES = {
    "first_sync": {"channel": EXAMPLE, "nfft": 128, "span": 8 * 48, "superframes": 80, "step": None},
    "step_6pct": {"channel": ["--clip", "0.01"], "nfft": 32, "span": 0, "step": 0.5},
    "step_19pct": {"channel": ["--clip", "0.01"], "nfft": 32, "span": 0, "step": 1.5},
    "step_19pct_unclipped": {"channel": ["--adc-rms", "32"], "nfft": 32, "span": 0, "step": 1.5},
}


def summary_counts(text):
    """The FRM's scale check counters of the model's summary line."""
    words = text.split()
    for at, word in enumerate(words):
        if word == "scale" and words[at + 1:at + 3] == ["checks", "failed"]:
            return int(words[at + 3].rstrip(",")), int(words[at + 10])
    raise RuntimeError(f"no scale check counts in the model's summary: {text.strip()}")


def measure(job):
    name, spc, folder = job
    case = CASES[name]
    began = time.time()
    vec = os.path.join(folder, name)
    run = vec + "_fixed"
    arguments = ["--mod", "64qam", "--snr-db", str(SNR_DB), "--spc", str(spc)] + case["channel"]
    if case["step"] is None:
        arguments += ["--superframes", str(case["superframes"])]
    else:
        symbols = STEP_AT + BUDGET + TAIL
        arguments += ["--clip-burst", f"{STEP_AT}:{symbols - STEP_AT}:{case['step']:g}",
                      "--superframes", str(-(-symbols // SF_LEN))]
    if "--seed" not in arguments:
        arguments += ["--seed", "1"]
    result = {}
    try:
        subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + arguments + ["--out", vec],
                       check=True, stdout=subprocess.DEVNULL)
        summary = subprocess.run([os.path.join(BUILD, "model", "dvk_model"), "--vec", vec, "--out", run,
                                  "--nfft", str(case["nfft"]), "--mod", str(MODS["64qam"]),
                                  "--cd-span", str(case["span"]), "--frm-checks"],
                                 check=True, stdout=subprocess.PIPE, text=True).stdout
        result["scale_failed"], result["scale_erased"] = summary_counts(summary)
        result["frm"] = next((line.split(": ", 1)[1] for line in summary.splitlines() if "frm checks" in line), "")
        _, locked, states = read_status(run)
        result["locked"] = locked
        result["exits"] = sum(1 for a, b in zip(states, states[1:]) if a == 9 and b != 9)
        if locked is not None:
            result.update(release(vec, run, spc, locked, case["step"] is not None))
    except (OSError, RuntimeError, SystemExit, subprocess.CalledProcessError, ValueError) as error:
        result["error"] = f"{type(error).__name__}: {error}"
    finally:
        shutil.rmtree(run, ignore_errors=True)
        shutil.rmtree(vec, ignore_errors=True)
    return name, result, time.time() - began


def release(vec, run, spc, locked, stepped):
    """Longest fully erased stretch per polarization after the reference beat, and the LLRs at full magnitude from
    LOCKED on. A stretch that lasts to the end of the run counts with the length it has there.

    The reference is the first LLR beat from LOCKED on, or with a step the first aligned beat that carries a symbol
    transmitted at or after the step.
    """
    dump = read_llr(run, spc, locked)
    erased = dump.erased
    scored = Truth(vec).score(dump)
    result = {"saturated": scored["saturated"], "wrong_full": scored["wrong_full"], "ber": scored["ber"],
              "payload_bits": scored["payload_bits"], "slip_wrong": scored["slip_wrong"], "rule": llr_rule(scored)}
    if stepped:
        after = np.flatnonzero((scored["index"] >= STEP_AT).any(axis=1))
        if len(after) == 0:
            raise RuntimeError("no aligned LLR beat carries a symbol sent after the step")
        first = int(after[0])
    else:
        first = 0
    result["room"] = (len(erased) - first) * spc
    result["gap"] = []
    for pol in (0, 1):
        shut = np.concatenate([[0], erased[first:, pol, :].all(axis=1).astype(np.int8), [0]])
        edges = np.flatnonzero(np.diff(shut))
        runs = edges[1::2] - edges[0::2]
        result["gap"].append(int(runs.max()) * spc if len(runs) else 0)
    tail = erased[-(1 << 17) // spc:]
    result["tail_open"] = float((~tail).mean())
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default=",".join(CASES))
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--name", default="model_scale_release")
    args = parser.parse_args()
    names = [name for name in args.cases.split(",") if name]
    if any(name not in CASES for name in names):
        raise SystemExit("FAIL unknown case")
    os.nice(5)
    checker = Checker(args.name)
    folder = os.path.join(BUILD, "model_test", args.name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    print(f"{args.name}: 64QAM at Es/N0 {SNR_DB} dB, P={args.spc}, FRM checks on, blind search; LLRs released on "
          f"each polarization within {BUDGET} symbols of the first LOCKED or of an ADC gain step at symbol "
          f"{STEP_AT}, and the unerased LLRs wrong at full magnitude from LOCKED on within the 1e-6 tail")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for name, result, took in pool.map(measure, [(name, args.spc, folder) for name in names]):
            if "error" in result:
                checker.check(f"{name} run", False, result["error"])
                continue
            if result["locked"] is None:
                checker.check(f"{name} locked", False, "no LOCKED")
                continue
            event = "the first LOCKED" if CASES[name]["step"] is None else "the step"
            print(f"{name}: LOCKED at clock {result['locked']}, left {result['exits']} times, scale checks failed "
                  f"{result['scale_failed']}, slots erased by the scale alone {result['scale_erased']}, "
                  f"payload BER {result['ber']:.2e} on {result['payload_bits']} bits, "
                  f"{result['tail_open']:.1%} of the last {1 << 17} symbols released ({took:.0f} s)")
            print(f"{name}: {result['frm']}")
            checker.check(f"{name} provoked", result["scale_erased"] >= PROVOKED_SLOTS,
                          f"{result['scale_erased']} slots erased by the framer's scale check alone "
                          f"(at least {PROVOKED_SLOTS}), {result['scale_failed']} failed scale checks")
            if result["room"] < BUDGET:
                checker.check(f"{name} release", False, f"only {result['room']} symbols after {event}")
            else:
                for pol, gap in zip("XY", result["gap"]):
                    checker.check(f"{name} release {pol}", gap <= BUDGET,
                                  f"longest stretch of {pol} erased in full {gap} symbols of the {result['room']} "
                                  f"after {event} (limit {BUDGET})")
            rule = result["rule"]
            checker.check(f"{name} confident", rule["confident"],
                          f"{result['wrong_full']} unerased LLRs wrong at full magnitude of {result['saturated']}, "
                          f"limit {rule['limit']} (Poisson mean {rule['mean']:.3g}); {result['slip_wrong']} "
                          "wrong-sign LLRs on slipped or misaligned symbols")
            sys.stdout.flush()
    shutil.rmtree(folder, ignore_errors=True)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
