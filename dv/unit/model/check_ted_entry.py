#!/usr/bin/env python3
"""TED model taken into the slow gear while its step still settles: mean step and NCO slips."""
import argparse
import json
import math
import os
import subprocess
import sys

import numpy as np

from common import OUT, UNIT, Checker, main_guard, read_adc_beats

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
ST_SIGNAL, ST_TIMING, ST_EQ_DD, ST_LOCKED = 1, 3, 8, 9
UNIT_MU = 1 << 15
# the acquisition target's channel: 64QAM at the BER target's SNR plus 3 dB, clock offset alone
CHANNEL = ["--mod", "64qam", "--snr-at-ber", "2e-2", "--margin", "3"]
SIGNAL_BEATS = 16
DD_BEATS = 128
MEAN_SYMBOLS = 1 << 12
SLOW_SYMBOLS = 1 << 19
# The error takes the branch nearest the NCO, so a sample phase that drifts half a sample from where
# the loop holds it has reached the branch point and the NCO has slipped.
SLIP_BOUND = 0.5
STEP_TOLERANCE = 0.05

# Entries into EQ_DD in words after TIMING, one before the fast gear's step has come within 5 % of the
# channel's and one about when it has. At P=64 that takes 1,500 to 1,900 words, at P=8 about 100, so P=8
# also enters at 1,024 words, nearer the sequencer's own pace.
CASES = {64: (256, (1000, 1600)), 8: (32, (64, 128, 1024))}
# At P=8 the loop does not pull in to +1,000 ppm from a start of 0, and the sequencer reaches EQ_DD only on
# the second attempt. Its first attempt runs in TIMING long enough for the loop's mean (2^A errors) without
# holding the phase, so the second starts from the fixed step of +1,000 ppm.
SECOND_ATTEMPT = {(8, 1000)}
FIRST_ATTEMPT_BEATS = 1024


def lead_beats(spc, ppm):
    """Beats before the TIMING of the attempt that the entries are counted from."""
    return SIGNAL_BEATS + (FIRST_ATTEMPT_BEATS + SIGNAL_BEATS if (spc, ppm) in SECOND_ATTEMPT else 0)


def signal_states(spc, ppm, beats):
    """SIGNAL before TIMING, with a first attempt ended by a timeout to SIGNAL where needed."""
    states = np.full(beats, ST_TIMING)
    states[:SIGNAL_BEATS] = ST_SIGNAL
    if (spc, ppm) in SECOND_ATTEMPT:
        states[SIGNAL_BEATS + FIRST_ATTEMPT_BEATS:lead_beats(spc, ppm)] = ST_SIGNAL
    return states


def adc_vector(spc, ppm, beats, seed):
    vec = os.path.join(OUT, f"ted_entry_p{spc}_{ppm}")
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py")] + CHANNEL +
                   ["--ppm", str(ppm), "--symbols", str((beats + 8) * spc), "--spc", str(spc), "--seed", str(seed),
                    "--out", vec], check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(vec, "header.json")) as handle:
        ratio = 1.0 / json.load(handle)["adc_sample_period"]
    codes, _ = read_adc_beats(vec, spc)
    samples = codes.transpose(1, 0, 2).reshape(4, -1)
    return samples[0] + 1j * samples[1], samples[2] + 1j * samples[3], ratio


def bins_of(pols, spc, nfft, beats):
    """Bins at the CDC's scale for a channel without dispersion: the DFT of the last N samples of each beat."""
    lanes = 2 * spc
    first = -(-nfft // lanes)
    out = []
    for pol in pols:
        level = pol * 64 / np.sqrt(np.mean(pol.real ** 2))
        level = np.clip(np.round(level.real), -512, 511) + 1j * np.clip(np.round(level.imag), -512, 511)
        frames = np.lib.stride_tricks.sliding_window_view(level, nfft)[first * lanes - nfft::lanes][:beats]
        spectrum = np.fft.fft(frames, axis=1) * 2.0 ** -(int(math.log2(nfft)) // 2)
        out.append(np.stack([np.clip(np.round(spectrum.real), -2048, 2047),
                             np.clip(np.round(spectrum.imag), -2048, 2047)], axis=-1).astype(np.int64))
    return np.stack(out, axis=1), first


def run_ted(spc, nfft, bins, states, tag):
    beats = len(states)
    table = np.zeros((beats + 4, 5 + 4 * nfft), dtype=np.int64)
    table[:beats, 0] = 1
    table[:beats, 3] = states
    table[beats:, 3] = states[-1]
    table[:, 4] = 65535
    table[:beats, 5:] = bins[:beats].reshape(beats, -1)
    stim = os.path.join(OUT, f"{tag}.stim")
    result = os.path.join(OUT, f"{tag}.out")
    np.savetxt(stim, table, fmt="%d")
    subprocess.run([UNIT, "ted", str(spc), "0", stim, result, f"nfft={nfft}"], check=True)
    words = []
    with open(result) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "1":
                words.append((int(fields[1]), int(fields[2])))
    if len(words) != beats:
        raise RuntimeError(f"{len(words)} timing words for {beats} beats")
    return np.array(words, dtype=np.int64)


def sample_phase(words, spc, ratio):
    """Position of each beat's first output on the channel's own sample grid, less the output's count."""
    lanes = 2 * spc
    phase = np.zeros(len(words))
    outputs = 0
    off_rule = np.zeros(len(words), dtype=bool)
    for beat, (mu, step) in enumerate(words):
        phase[beat] = (beat * lanes + mu / UNIT_MU) / ratio - outputs
        count = next((j for j in range(lanes + 2) if j * UNIT_MU + mu + ((j * step) >> 6) >= lanes * UNIT_MU), None)
        if count is None:
            off_rule[beat] = True
            count = lanes + 1
        if beat + 1 < len(words):
            following = mu + ((count * step) >> 6) + (count - lanes) * UNIT_MU
            off_rule[beat] |= following != words[beat + 1][0]
        outputs += count
    return phase, off_rule


def pull_in(steps, expected, window):
    """Words until the mean step over a window first comes, and then stays, within 5 % of the channel's."""
    mean = np.convolve(steps, np.ones(window) / window, mode="valid")
    near = np.abs(mean - expected) <= STEP_TOLERANCE * expected
    first = int(np.argmax(near)) + window if near.any() else None
    off = np.flatnonzero(~near)
    if len(off) and off[-1] == len(mean) - 1:
        return first, None
    return first, window - 1 if len(off) == 0 else int(off[-1]) + window


def run_size(checker, spc, ppm, seed, entries):
    nfft = CASES[spc][0]
    per_mean = MEAN_SYMBOLS // spc
    slow_beats = SLOW_SYMBOLS // spc
    lead = lead_beats(spc, ppm)
    beats = lead + max(entries) + slow_beats + 4
    x, y, ratio = adc_vector(spc, ppm, beats + 8, seed)
    bins, _ = bins_of((x, y), spc, nfft, beats)
    expected = (ratio - 1.0) * (1 << 21)
    tag = f"ted_entry_p{spc}_{ppm}"

    # the fast gear alone, for the pull-in the entries are placed against
    states = signal_states(spc, ppm, beats)
    words = run_ted(spc, nfft, bins, states, f"{tag}_fast")
    near, settled = pull_in(words[lead:, 1], expected, 64)
    _, held = pull_in(words[lead:, 1], expected, per_mean)
    print(f"P={spc} N={nfft} +{ppm} ppm from start step {words[lead, 1]}, step {expected:.1f}: in the fast "
          f"gear alone the mean over 64 words first within 5 % at word {near} after TIMING and for good from "
          f"word {settled}, the mean over {per_mean} words for good from word {held}")
    if (spc, ppm) in SECOND_ATTEMPT:
        checker.check(f"P={spc}_+{ppm}_ppm_second_start", words[lead, 1] == 2097,
                      f"second attempt from step {words[lead, 1]}, the fixed step 2097 expected after a first "
                      f"attempt that did not hold the phase")

    for entry in entries:
        enter = lead + entry
        states = signal_states(spc, ppm, beats)
        states[enter:enter + DD_BEATS] = ST_EQ_DD
        states[enter + DD_BEATS:] = ST_LOCKED
        words = run_ted(spc, nfft, bins, states, f"{tag}_{entry}")

        # the first step of the slow gear reaches the word of bins three clocks after the entry
        slow = words[enter + 3:, 1]
        before = words[enter - 64:enter, 1].mean()
        first_mean = slow[:per_mean].mean()
        worst = max(abs(slow[k:k + per_mean].mean() - expected) for k in range(0, len(slow) - per_mean + 1, per_mean))
        mean = slow.mean()
        label = f"P={spc} +{ppm} ppm entry {entry}"
        checker.check(f"{label} step", abs(mean - expected) <= STEP_TOLERANCE * expected,
                      f"mean step {mean:.1f} over the {len(slow)} words of the slow gear for {expected:.1f} "
                      f"({100 * (mean / expected - 1):+.2f} %), last 64 fast words {before:.1f}, first slow step "
                      f"{slow[0]}, first {MEAN_SYMBOLS} symbols {first_mean:.1f}, worst {MEAN_SYMBOLS}-symbol "
                      f"mean {worst:.1f} off")

        phase, off_rule = sample_phase(words, spc, ratio)
        held = phase[enter + 3:]
        off_rule = int(off_rule[enter + 3:].sum())
        means = held[:len(held) // per_mean * per_mean].reshape(-1, per_mean).mean(axis=1)
        drift = means.max() - means.min()
        checker.check(f"{label} slip", drift < SLIP_BOUND and off_rule == 0,
                      f"sample phase over {MEAN_SYMBOLS}-symbol means moves {drift:.3f} sample peak to peak in "
                      f"the slow gear (bound {SLIP_BOUND}), {means[-1] - means[0]:+.3f} from first to last, "
                      f"{off_rule} words off the resampler rule")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sizes", default="64,8", help="P of the runs, N from P (64: 256, 8: 32)")
    parser.add_argument("--ppm", default="500,1000")
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    os.makedirs(OUT, exist_ok=True)
    if not os.path.isfile(UNIT):
        raise RuntimeError(f"{UNIT} is missing")
    checker = Checker("model_ted_entry")
    for spc in (int(v) for v in args.sizes.split(",")):
        for ppm in (int(v) for v in args.ppm.split(",")):
            run_size(checker, spc, ppm, args.seed, CASES[spc][1])
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
