#!/usr/bin/env python3
"""Stimulus and checker for the blind scan: CDC and TED against the reference model, clock by clock."""
import argparse
import json
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
SMP_W = 10
IDLE_EVERY = 5
SIGNAL_AT = 20
SCAN_AT = 1500
TONE_THR = 512
ST_IDLE, ST_SIGNAL, ST_CD_SCAN, ST_TIMING, ST_EQ_CMA, ST_FO_COARSE, ST_LOCKED = 0, 1, 2, 3, 4, 5, 9
CD_SCAN = 2
SC_COARSE, SC_DONE, SC_FAIL = 3, 10, 11
# a winner within two symbols of the channel's span is a find
TOLERANCE = 16

# name: FFT size, source, channel span (symbols), offset (Hz), CD_SPAN, CD_RANGE, expected result, clocks
CASES = {
    "flat": (32, "chan", 0, 0.0, 0, 0, "done", 11400),
    "pos6": (32, "chan", 6, 1e9, 0, 0, "done", 9000),
    "notone": (32, "noise", None, 0.0, 0, 16, "fail", 9000),
    "gap": (32, "chan", 0, 0.0, 0, 0, "fail", 8600),
    "span48": (128, "chan", 48, 0.0, 256, 28, "done", 17000),
    "span48_whole": (128, "chan", 48, 2e9, 0, 0, "done", 18600),
    "span48_alias": (128, "chan", 48, 2e9, 0, 0, "alias", 18600),
}
# Cases whose channel vector is shorter than the run. Beyond it the last
# REPEAT clocks of beats are sent again, so that span48_whole keeps the
# realization on which the sweep finds the span itself.
VECTOR_CLOCKS = {"span48_whole": 17000, "flat": 11000}
REPEAT = 4000
# A stretch without input cuts the trial in progress short, so the scan must
# fail. The range of notone reaches past the limit on both sides, where the
# trials are clamped to the same grid as with no range at all.
GAPS = {"gap": (2400, 3000)}
# Runs that restart acquisition part-way through a scan and then scan again
RESTART = {"flat": 3000}
# Sequencer states after the scan has decided, from the given clock on, and
# what each later entry to CD_SCAN must load: the winner's alias after EQ_CMA
# failed on the winner, the span that last got past EQ_CMA, or a new sweep.
WALKS = {
    "flat": [(9700, ST_TIMING, None), (9800, ST_EQ_CMA, None), (9900, ST_FO_COARSE, None),
             (10000, ST_SIGNAL, None), (10020, ST_CD_SCAN, "reuse"), (10200, ST_TIMING, None),
             (10300, ST_EQ_CMA, None), (10400, ST_FO_COARSE, None), (10500, ST_LOCKED, None),
             (10600, ST_TIMING, None), (10700, ST_EQ_CMA, None), (10800, ST_SIGNAL, None),
             (10820, ST_CD_SCAN, "reuse"), (11000, ST_TIMING, None), (11100, ST_EQ_CMA, None),
             (11200, ST_SIGNAL, None), (11220, ST_CD_SCAN, "sweep")],
    "span48": [(13000, ST_TIMING, None), (13100, ST_EQ_CMA, None), (13300, ST_SIGNAL, None),
               (13320, ST_CD_SCAN, "sweep")],
    "span48_whole": [(16000, ST_TIMING, None), (16100, ST_EQ_CMA, None), (16300, ST_SIGNAL, None),
                     (16320, ST_CD_SCAN, "alias"), (16600, ST_TIMING, None), (16700, ST_EQ_CMA, None),
                     (16800, ST_FO_COARSE, None), (16900, ST_SIGNAL, None), (16920, ST_CD_SCAN, "reuse"),
                     (17200, ST_TIMING, None), (17300, ST_EQ_CMA, None), (17400, ST_FO_COARSE, None),
                     (17500, ST_LOCKED, None), (17600, ST_SIGNAL, None), (17620, ST_CD_SCAN, "reuse"),
                     (17900, ST_TIMING, None), (18000, ST_EQ_CMA, None), (18100, ST_FO_COARSE, None),
                     (18200, ST_SIGNAL, None), (18220, ST_CD_SCAN, "sweep")],
}
WALKS["span48_alias"] = WALKS["span48_whole"]


def alias_period(nfft):
    """Period of the tone metric in the span, (1 + 0.2) N / 2 symbols, in 1/8 symbol and rounded."""
    return (24 * nfft + 2) // 5


def chan_source(name, nfft, span, offset, clocks, directory, seed):
    """FE output beats of the reference model on a chan.py vector, and the channel's span from its header."""
    vec = os.path.join(directory, "vec")
    symbols = 8 * (clocks + 64)
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", "16qam", "--snr-at-ber", "2e-2",
                    "--margin", "3", "--cd", str(span), "--fo", str(offset), "--symbols", str(symbols), "--spc", "8",
                    "--seed", str(seed), "--out", vec], check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(vec, "header.json")) as handle:
        truth = json.load(handle)["params"]["cd"]
    run = os.path.join(directory, "fe_run")
    tool = os.path.join(os.environ.get("BUILD", "build"), "model", "dvk_model")
    subprocess.run([tool, "--vec", vec, "--out", run, "--no-cdc"], check=True, stdout=subprocess.DEVNULL)
    beats = {}
    with open(os.path.join(run, "fe.txt")) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            clock, _, suspect, data = line.split()
            beats[int(clock)] = (int(suspect), data)
    return beats, float(truth)


def noise_source(clocks, seed):
    """White Gaussian samples at the FE's level: no clock tone at all."""
    rng = np.random.default_rng(seed)
    beats = {}
    mask = (1 << SMP_W) - 1
    for clock in range(64, clocks):
        if clock % IDLE_EVERY == 0:
            continue
        words = np.clip(np.round(rng.normal(0.0, 64.0, (32, 2))), -512, 511).astype(int)
        value = 0
        for re, im in reversed(words.tolist()):
            value = (value << 20) | ((im & mask) << SMP_W) | (re & mask)
        beats[clock] = (0, format(value, "0160x"))
    return beats, None


def signed_span(field):
    value = int(field)
    return value - 4096 if value >= 2048 else value


def generate(args):
    nfft, source, span, offset, cd_span, cd_range, _, clocks = CASES[args.case]
    os.makedirs(args.dir, exist_ok=True)
    vector_clocks = VECTOR_CLOCKS.get(args.case, clocks)
    if source == "chan":
        beats, truth = chan_source(args.case, nfft, span, offset, vector_clocks, args.dir, args.seed)
    else:
        beats, truth = noise_source(clocks, args.seed)
    restart_at = RESTART.get(args.case)
    model_lines, hex_lines = [], []
    for clock in range(clocks):
        state = ST_IDLE if clock < SIGNAL_AT else (ST_SIGNAL if clock < SCAN_AT else ST_CD_SCAN)
        restart = 0
        if restart_at is not None and clock >= restart_at:
            restart = int(clock == restart_at)
            state = ST_SIGNAL if clock < restart_at + 40 else ST_CD_SCAN
        for at, walk_state, _ in WALKS.get(args.case, []):
            if clock >= at:
                state = walk_state
        source_clock = clock
        while source_clock >= vector_clocks:
            source_clock -= REPEAT
        suspect, data = beats.get(source_clock, (0, "0" * 160))
        valid = int(source_clock in beats)
        gap = GAPS.get(args.case)
        if gap is not None and gap[0] <= clock < gap[1]:
            suspect, data, valid = 0, "0" * 160, 0
        model_lines.append(f"{valid} {suspect} {restart} {state} {CD_SCAN} {cd_span} {cd_range} {TONE_THR} {data}")
        value = restart
        for field, width in ((state, 4), (CD_SCAN, 2), (cd_span & 0xFFF, 12), (cd_range, 8), (TONE_THR, 16),
                             (suspect, 1), (valid, 1)):
            value = (value << width) | field
        hex_lines.append(format(value, "x") + data)
    with open(os.path.join(args.dir, "stim.txt"), "w") as handle:
        handle.write("\n".join(model_lines) + "\n")
    with open(os.path.join(args.dir, "stim.hex"), "w") as handle:
        handle.write("\n".join(hex_lines) + "\n")
    with open(os.path.join(args.dir, "case.json"), "w") as handle:
        json.dump({"truth": truth, "clocks": clocks, "nfft": nfft}, handle)
    print(clocks)


def check(args):
    nfft, _, _, _, cd_span, cd_range, expected, clocks = CASES[args.case]
    with open(os.path.join(args.dir, "case.json")) as handle:
        truth = json.load(handle)["truth"]
    rows = {}
    for side in ("model", "rtl"):
        with open(os.path.join(args.dir, f"{side}.txt")) as handle:
            rows[side] = [line.split() for line in handle if line.strip()]
    problems = []
    names = ["clock", "bin_valid", "bin_bank", "bin_offset", "tone_valid", "tone", "tone_bank", "cd_est", "cd_done",
             "cd_fail", "tim_lock", "scan_own", "scan_span", "scan_state", "smp_valid"]
    if len(rows["model"]) != clocks or len(rows["rtl"]) != clocks:
        problems.append(("lines", f"{len(rows['model'])} model and {len(rows['rtl'])} design lines, "
                                  f"expected {clocks}"))
    mismatches = 0
    for model, rtl in zip(rows["model"], rows["rtl"]):
        if model != rtl:
            if mismatches < 5:
                diff = [f"{n} {m}/{r}" for n, m, r in zip(names, model, rtl) if m != r]
                problems.append(("model", f"clock {model[0]}: model/design " + ", ".join(diff)))
            mismatches += 1
    if mismatches:
        problems.append(("model", f"{mismatches} clocks differ"))

    # outcome of the model's scan, which the design matched above, before any later entry to CD_SCAN
    walk = WALKS.get(args.case, [])
    before_walk = walk[0][0] - 1 if walk else len(rows["model"]) - 1
    final = rows["model"][before_walk]
    state = int(final[13])
    span = signed_span(final[12])
    decided = next((int(r[0]) for r in rows["model"] if int(r[13]) in (SC_DONE, SC_FAIL)), None)
    detail = f"scan state {state}, span {span / 8:+.3f} symbols, decided at clock {decided}"
    if truth is not None:
        detail += f", channel span {truth:+.1f}"
    if expected in ("done", "alias"):
        # the alias case's sweep picks the peak one alias period below the channel's span
        aim = 8 * truth - (alias_period(nfft) if expected == "alias" else 0)
        if state != SC_DONE or int(final[8]) != 1:
            problems.append(("no_win", f"no win: {detail}"))
        elif abs(span - aim) > TOLERANCE:
            problems.append(("wrong_span", f"wrong span: {detail}, expected {aim / 8:+.3f}"))
    elif state != SC_FAIL or int(final[9]) != 1:
        problems.append(("no_cd_fail", f"no cd_fail: {detail}"))

    # each later entry: a retry without a sweep, or a new sweep
    limit = 4 * (nfft - 16)
    half = 8 * cd_range if cd_range else limit
    low = max(-limit, cd_span - half)
    for index, (at, _, load) in enumerate(walk):
        if load is None:
            continue
        until = walk[index + 1][0] - 1 if index + 1 < len(walk) else len(rows["model"]) - 1
        held = signed_span(rows["model"][at - 1][12])
        after = rows["model"][at + 1]
        end = rows["model"][until]
        got = f"state {after[13]} after the entry, at clock {until} state {end[13]}, cd_done {end[8]}, " \
              f"span {signed_span(end[12]) / 8:+.3f}"
        if load == "sweep":
            ok = int(after[13]) not in (SC_DONE, SC_FAIL) and int(end[13]) >= SC_COARSE and int(end[13]) < SC_DONE
            want = "a new sweep"
        else:
            if load == "alias":
                target = held - alias_period(nfft)
                target = target if target >= low else held + alias_period(nfft)
            else:
                target = held
            ok = int(after[13]) == SC_DONE and int(end[13]) == SC_DONE and int(end[8]) == 1 and \
                signed_span(end[12]) == target and signed_span(end[7]) == target
            want = f"{load} {target / 8:+.3f} symbols"
        detail += f"; entry at {at}: {want}, {got}"
        if not ok:
            problems.append(("entry", f"entry at clock {at}: expected {want}, got {got}"))
    status = "PASS " if not problems else ""
    print(f"{status}cdc_scan {args.case} (N={nfft}): {detail}, {clocks - mismatches} of {clocks} clocks equal")
    for _, problem in problems:
        print(f"  {problem}")
    # one line per failed check, the first problem of each kind
    for kind in dict.fromkeys(kind for kind, _ in problems):
        text = next(text for k, text in problems if k == kind)
        print(f"FAIL cdc_scan.n{nfft}.{args.case}.{kind}: {text}")
    return 0 if not problems else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("--case")
    parser.add_argument("--dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.action == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
