#!/usr/bin/env python3
"""Model chain at the SNR of the BER target: no uncorrected cycle slip in 2^22 symbols after LOCKED."""
import argparse
import os
import shutil
import subprocess
import sys

import numpy as np

from common import BUILD, SPC, Checker, Truth, main_guard, read_llr, read_status
from check_lock import CHANNEL, MODS, NFFT, ROOT, cpr_slips, model_options, released_share, run_model, summary_field

AFTER_LOCK = 1 << 22
SF_LEN = 8192
# room for a lock at the end of the 2^19-symbol budget before the 2^22 symbols
LOCK_SUPERFRAMES = 64



def run_one(checker, mod, superframes, pilots, keep, reuse, margin, cpr_ctrl=None, nfft=NFFT):
    # the example channel at the SNR of the BER target itself, unless a margin is asked for
    channel = list(CHANNEL)
    channel[channel.index("--margin") + 1] = str(margin)
    vec = os.path.join(BUILD, "model_test", checker.name,
                       f"robust_{mod}_{superframes}_p{SPC}_n{nfft}" + (f"_margin{margin:g}" if margin else ""))
    run = vec + ("_pilots" if pilots else "_blind")
    if reuse:
        with open(os.path.join(run, "summary.txt")) as handle:
            model = handle.read()
    else:
        subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod] + channel +
                       ["--superframes", str(superframes), "--spc", str(SPC), "--out", vec],
                       check=True, stdout=subprocess.DEVNULL)
        model = run_model(vec, run, mod, model_options(True, pilots, cpr_ctrl=cpr_ctrl), nfft=nfft)
        with open(os.path.join(run, "summary.txt"), "w") as handle:
            handle.write(model)
    print(f"{mod} model: {model.strip()}")
    confirmed = summary_field(model, "slips confirmed ")
    if confirmed is None:
        raise SystemExit(f"FAIL no check counts in the model's summary: {model.strip()}")

    clear, locked, states = read_status(run)
    exits = sum(1 for a, b in zip(states, states[1:]) if a == 9 and b != 9)
    checker.check(f"{mod} locked", locked is not None,
                  f"LOS clear at clock {clear}, LOCKED at {locked}, left {exits} times, last state "
                  f"{states[-1] if states else None}, pilots {'on' if pilots else 'off'}, P={SPC}, N={nfft}")
    if locked is None:
        return

    truth = Truth(vec)
    header = truth.header
    dump = read_llr(run, SPC)
    after = SPC * int(np.sum(dump.clocks >= locked))
    checker.check(f"{mod} length", after >= AFTER_LOCK and margin == 0,
                  f"{after} symbols per polarization from LOCKED on ({superframes} superframes, "
                  f"Es/N0 {header['esn0_db']:.2f} dB, {margin:g} dB above the target's SNR, "
                  f"clipped {header['clipped_fraction']:.4f}), "
                  f"target {AFTER_LOCK}")

    # slips of the phase search against the truth, corrected or not
    (slips_x, symbols_x), (slips_y, symbols_y) = cpr_slips(vec, run, header["grid_step"])
    print(f"{mod} cpr slips in LOCKED: X {slips_x} in {symbols_x} symbols, Y {slips_y} in {symbols_y}; "
          f"slips confirmed by the FRM {confirmed.split()[0]}")

    result = truth.score(dump)
    turned = sum(n for (turns, shift), n in result["slip_fits"].items() if shift == 0)
    shifted = sum(n for (turns, shift), n in result["slip_fits"].items() if shift != 0)
    print(f"{mod} llr: {result['payload_bits']} payload bits unerased, BER {result['ber']:.3e} "
          f"(X {result['pol_ber'][0]:.3e}, Y {result['pol_ber'][1]:.3e}), wrong at full magnitude "
          f"{result['wrong_full']}, {released_share(run, locked, SPC):.1%} of the symbols from LOCKED on released")
    checker.check(f"{mod} no uncorrected slip", turned == 0,
                  f"{result['slip_symbols']} unerased symbols fit a turned or shifted transmission "
                  f"({turned} windows turned, {shifted} shifted), {result['slip_wrong']} of their LLRs with the "
                  f"wrong sign")
    checker.check(f"{mod} misaligned erased", result["unaligned"] == 0 and shifted == 0,
                  f"{result['unaligned']} unerased symbols outside a known frame alignment, "
                  f"{shifted} unerased windows one symbol early or late")
    checker.check(f"{mod} released", result["payload_bits"] > 0, f"{result['payload_bits']} payload bits unerased")



def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="qpsk,16qam")
    parser.add_argument("--pilots", default="qpsk", help="modulations that run with MODE.PILOTS on")
    parser.add_argument("--nfft", type=int, default=NFFT, help="CDC size N (P comes from SPC)")
    parser.add_argument("--superframes", type=int, default=LOCK_SUPERFRAMES + AFTER_LOCK // SF_LEN,
                        help="vector length; a shorter one fails the length check")
    parser.add_argument("--margin", type=float, default=0.0,
                        help="dB above the SNR of the BER target, for runs outside the target")
    parser.add_argument("--keep", action="store_true", help="keep the vector and the model's dumps")
    parser.add_argument("--reuse", action="store_true", help="score the kept vector and dumps of an earlier run")
    parser.add_argument("--name", default="model_robust")
    parser.add_argument("--cpr-ctrl", type=lambda v: int(v, 0), default=None,
                        help="CPR_CTRL written before ACQ_START, for example 0x601 for the winner-jump flag at 6")
    args = parser.parse_args()
    checker = Checker(args.name)
    for mod in args.mods.split(","):
        if mod not in MODS:
            raise SystemExit(f"FAIL unknown modulation {mod}")
        try:
            run_one(checker, mod, args.superframes, mod in args.pilots.split(","), args.keep, args.reuse,
                    args.margin, args.cpr_ctrl, args.nfft)
        finally:
            # the vector and the dumps of 2^22 symbols take about 1 GB
            if not args.keep:
                shutil.rmtree(os.path.join(BUILD, "model_test", args.name), ignore_errors=True)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
