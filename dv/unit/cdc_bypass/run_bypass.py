#!/usr/bin/env python3
"""Stimulus and checker for the CDC without the compensator: the model in every clock, the samples against the chapter."""
import argparse
import json
import math
import os
import sys

import numpy as np

SMP_W = 10
IDLE_EVERY = 5
SIGNAL_AT = 20
RESTART_AT = 1200
IDLE_STRETCH = (1500, 1530)
GAP = (700, 740)
TONE = (300, 500)
ST_IDLE, ST_SIGNAL = 0, 1

# name: SPC, NFFT, clocks
CASES = {
    "p8_n32": (8, 32, 2600),
    "p4_n16": (4, 16, 2600),
}


def beat_words(rng, spc, clock):
    """Samples of both polarizations, Gaussian at the FE's level, or a tone near full scale."""
    lanes = 2 * spc
    if TONE[0] <= clock < TONE[1]:
        n = clock * lanes + np.arange(lanes)
        tone = 505 * np.exp(2j * math.pi * 0.19 * n)
        words = np.stack([np.round(tone.real), np.round(tone.imag)], axis=1)
        words = np.concatenate([words, -words[:, ::-1]])
    else:
        words = np.round(rng.normal(0.0, 72.0, (2 * lanes, 2)))
    return np.clip(words, -512, 511).astype(int)


def to_hex(words):
    mask = (1 << SMP_W) - 1
    value = 0
    for re, im in reversed(words.tolist()):
        value = (value << 2 * SMP_W) | ((im & mask) << SMP_W) | (re & mask)
    return format(value, f"0{len(words) * 5}x")


def generate(args):
    spc, nfft, clocks = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.dir, exist_ok=True)
    model_lines, hex_lines, beats = [], [], []
    mode, span, width = 0, 0, 0
    for clock in range(clocks):
        state = ST_IDLE if clock < SIGNAL_AT or IDLE_STRETCH[0] <= clock < IDLE_STRETCH[1] else ST_SIGNAL
        # IDLE is left only with acq_restart, as the control unit's ACQ_START does
        restart = int(clock in (SIGNAL_AT, RESTART_AT, IDLE_STRETCH[1]))
        valid = int(clock % IDLE_EVERY != 0 and not GAP[0] <= clock < GAP[1])
        suspect = int(valid and rng.random() < 0.02)
        # dispersion settings change now and then, and the unit must ignore them
        if clock % 97 == 0:
            mode, span, width = int(rng.integers(0, 3)), int(rng.integers(0, 4096)), int(rng.integers(0, 256))
        words = beat_words(rng, spc, clock) if valid else np.zeros((4 * spc, 2), dtype=int)
        data = to_hex(words)
        beats.append({"valid": valid, "suspect": suspect, "restart": restart, "words": words.tolist()})
        model_lines.append(f"{valid} {suspect} {restart} {state} {mode} {span} {width} {data}")
        value = restart
        for field, bits in ((state, 4), (mode, 2), (span, 12), (width, 8), (suspect, 1), (valid, 1)):
            value = (value << bits) | field
        hex_lines.append(format(value, "x") + data)
    with open(os.path.join(args.dir, "stim.txt"), "w") as handle:
        handle.write("\n".join(model_lines) + "\n")
    with open(os.path.join(args.dir, "stim.hex"), "w") as handle:
        handle.write("\n".join(hex_lines) + "\n")
    with open(os.path.join(args.dir, "beats.json"), "w") as handle:
        json.dump(beats, handle)
    print(clocks)


def chapter_samples(spc, nfft, beats):
    """Output beats by clock from the chapter: lane j of the beat for input beat b is stream sample
    b*2P + j - D, at latency 8L + 5, once the history holds N - 2P samples since the last restart."""
    lanes = 2 * spc
    stages = int(math.log2(nfft))
    latency = 8 * stages + 5
    delay = (nfft - lanes) // 2
    history_beats = nfft // lanes - 1
    stream = [[], []]
    expected = {}
    filled = 0
    for clock, beat in enumerate(beats):
        if beat["valid"]:
            for pol in range(2):
                stream[pol].extend(beat["words"][pol * lanes:(pol + 1) * lanes])
            if not beat["restart"] and filled >= history_beats:
                start = len(stream[0]) - lanes - delay
                expected[clock + latency] = [stream[pol][start + j] for pol in range(2) for j in range(lanes)]
            filled += 1
        if beat["restart"]:
            filled = 0
    return expected


def unpack(hex_text, words):
    value = int(hex_text, 16)
    out = []
    for k in range(words):
        re = (value >> (k * 2 * SMP_W)) & 0x3FF
        im = (value >> (k * 2 * SMP_W + SMP_W)) & 0x3FF
        out.append([re - 1024 if re >= 512 else re, im - 1024 if im >= 512 else im])
    return out


def check(args):
    spc, nfft, clocks = CASES[args.case]
    rows = {}
    for side in ("model", "rtl"):
        with open(os.path.join(args.dir, f"{side}.txt")) as handle:
            rows[side] = [line.split() for line in handle if line.strip()]
    problems = []
    names = ["clock", "smp_valid", "smp_suspect", "smp_data", "bin_valid", "bin_bank", "bin_data", "offset", "cd_est",
             "cd_done", "cd_fail"]
    if len(rows["model"]) != clocks or len(rows["rtl"]) != clocks:
        problems.append(f"{len(rows['model'])} model and {len(rows['rtl'])} design lines, expected {clocks}")
    mismatches = 0
    for model, rtl in zip(rows["model"], rows["rtl"]):
        if model != rtl:
            if mismatches < 5:
                diff = [n for n, m, r in zip(names, model, rtl) if m != r]
                problems.append(f"clock {model[0]}: model and design differ in " + ", ".join(diff))
            mismatches += 1
    if mismatches:
        problems.append(f"{mismatches} clocks differ")

    # samples and their latency from the chapter
    with open(os.path.join(args.dir, "beats.json")) as handle:
        beats = json.load(handle)
    expected = chapter_samples(spc, nfft, beats)
    got = {int(r[0]): unpack(r[3], 4 * spc) for r in rows["rtl"] if r[1] == "1"}
    late = [c for c in expected if c < clocks and c not in got]
    extra = [c for c in got if c not in expected]
    wrong = [c for c in got if c in expected and got[c] != expected[c]]
    if late or extra or wrong:
        problems.append(f"samples against the chapter: {len(late)} beats missing, {len(extra)} extra, "
                        f"{len(wrong)} with other samples (first {sorted(late + extra + wrong)[:3]})")
    after = sum(1 for c in got if c > IDLE_STRETCH[1])
    offsets = {r[7] for r in rows["rtl"]}
    if len(got) < clocks // 2 or after < clocks // 4 or len(offsets) < 3:
        problems.append(f"too little compared: {len(got)} sample beats, {after} after the last restart, "
                        f"{len(offsets)} offset values")
    status = "PASS" if not problems else "FAIL"
    print(f"{status} cdc_bypass {args.case}: {clocks - mismatches} of {clocks} clocks equal to the model, "
          f"{len(got)} sample beats at delay D and latency 8L+5 ({after} after the last restart), "
          f"{len(offsets)} offset values")
    for problem in problems:
        print(f"  {problem}")
    return 0 if not problems else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check", "size"])
    parser.add_argument("--case")
    parser.add_argument("--dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.action == "size":
        print(*CASES[args.case][:2])
        return 0
    if args.action == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
