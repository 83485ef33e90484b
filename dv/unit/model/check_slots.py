#!/usr/bin/env python3
"""Radial error per slot of the superframe on the example channel, against the transmitted symbols."""
import argparse
import os
import subprocess
import sys

import numpy as np

from check_lock import CHANNEL, ROOT, run_model
from common import BUILD, SPC, Checker, Truth, main_guard, read_adc_beats, read_llr, read_status
from stream_snr import align, read_sent, read_stream

SF_LEN = 8192
SLOT = 32
SLOTS = SF_LEN // SLOT
EARLY = range(2, 8)
LATE = range(8, SLOTS)
# slots 2 to 7 may exceed the mean of slots 8 to 255 by this share
LIMIT = 1.05
# symbols after the first LOCKED that are left out, so that the equalizer has settled
SETTLE_SYMBOLS = 16384
# fewest payload symbols a slot must have for the rule to be applied
MIN_PER_SLOT = 1000
# the FE's output beat at clock c holds the ADC beat of clock c - LAG when the ADC has no gaps
FE_LAGS = range(10, 18)


def aligned(run, name, sent, locked):
    """Stream index, polarization, transmitted index and source of every aligned symbol after the settling time."""
    clocks, y = read_stream(os.path.join(run, f"{name}.txt"), SPC, False)
    symbol_clock = np.repeat(clocks, SPC)
    rows = []
    for pol, start, end, source, conj, offset in align(y, sent):
        index = np.arange(start, end)
        index = index[symbol_clock[index] >= locked + SETTLE_SYMBOLS // SPC]
        sent_index = index + offset
        inside = (sent_index >= 0) & (sent_index < sent.shape[1])
        index, sent_index = index[inside], sent_index[inside]
        rows.append((index, np.full(len(index), pol), sent_index, np.full(len(index), source)))
    if not rows:
        return y, [np.zeros(0, dtype=np.int64)] * 4
    return y, [np.concatenate(part) for part in zip(*rows)]


def radial_per_slot(y, symbols, sent, position, kind):
    """RMS radial error of the payload per slot in units of the point spacing 2D, and the count per slot.

    The received magnitude is scaled by a least-squares gain per polarization and
    transmitted superframe, so that a slow drift of the output level does not
    count while a dip within the superframe does.
    """
    index, pol, sent_index, source = symbols
    payload = kind[sent_index] == 0
    index, pol, sent_index, source = index[payload], pol[payload], sent_index[payload], source[payload]
    received = np.abs(y[pol, index])
    wanted = np.abs(sent[source, sent_index])
    group = (sent_index // SF_LEN) * 2 + pol
    squares = np.zeros(SLOTS)
    counts = np.zeros(SLOTS, dtype=np.int64)
    for key in np.unique(group):
        part = group == key
        if part.sum() < SF_LEN // 2:
            continue
        gain = np.sum(received[part] * wanted[part]) / np.sum(received[part] ** 2)
        error = (gain * received[part] - wanted[part]) / 2
        slot = position[sent_index[part]] // SLOT
        np.add.at(squares, slot, error ** 2)
        np.add.at(counts, slot, 1)
    return np.sqrt(squares / np.maximum(counts, 1)), counts


def fe_gain_per_slot(vec, run, ratio):
    """AGC gain per slot of ADC time relative to its mean, from the FE output and ADC powers of each beat."""
    lanes = 2 * SPC
    adc, idle = read_adc_beats(vec, SPC)
    if idle:
        raise SystemExit("FAIL the FE gain needs an ADC stream without gaps")
    clocks, smp = read_stream(os.path.join(run, "fe.txt"), 2 * SPC, False)
    # read_stream gives (2, beats * 2P) for P = 2P lanes of samples
    fe = np.stack([smp[0].real, smp[0].imag, smp[1].real, smp[1].imag]).reshape(4, len(clocks), lanes)
    fe = fe.transpose(1, 0, 2)

    # The skew window puts ADC sample 2P·b + l - 8 in lane l, so one beat is
    # compared with the halves of two ADC beats.
    flat = adc.transpose(1, 0, 2).reshape(4, -1)
    best = None
    for lag in FE_LAGS:
        beat = clocks - lag
        use = (beat >= 1) & (beat < len(adc))
        first = (beat[use][:, None] * lanes + np.arange(lanes)[None, :] - 8)
        raw = flat[:, first].transpose(1, 0, 2)
        score = np.sum(raw[:, 0] * fe[use][:, 0])
        if best is None or score > best[0]:
            best = (score, lag, use, raw, beat[use])
    _, lag, use, raw, beat = best
    raw = raw - raw.mean(axis=2, keepdims=True)
    gain = np.sqrt(np.sum(fe[use] ** 2, axis=2) / np.maximum(np.sum(raw ** 2, axis=2), 1))
    when = (lanes * beat - 8 + (lanes - 1) / 2) / 2 / ratio
    slot = (np.floor(when).astype(np.int64) % SF_LEN) // SLOT
    keep = when >= 2 * SF_LEN
    per_slot = np.array([gain[keep & (slot == s)].mean(axis=0) for s in range(SLOTS)])
    return per_slot / per_slot[LATE].mean(axis=0), lag


def run_one(checker, mod, superframes, nfft, clip):
    vec = os.path.join(BUILD, "model_test", checker.name, f"slots_{mod}_{superframes}_clip{clip}")
    channel = list(CHANNEL)
    channel[channel.index("--clip") + 1] = str(clip)
    subprocess.run([sys.executable, os.path.join(ROOT, "model", "chan.py"), "--mod", mod] + channel +
                   ["--superframes", str(superframes), "--spc", str(SPC), "--out", vec],
                   check=True, stdout=subprocess.DEVNULL)
    run = vec + "_model"
    print(f"{mod} model: {run_model(vec, run, mod, ['--frm-checks'], nfft=nfft).strip()}")
    _, locked, _ = read_status(run)
    if locked is None:
        checker.check(f"{mod} locked", False, "the model never reached LOCKED")
        return
    truth = Truth(vec)
    header, slot_bits = truth.header, truth.slot_bits
    position, kind, labels = truth.position, truth.kind, truth.labels
    sent = read_sent(vec)

    gain, lag = fe_gain_per_slot(vec, run, 1.0 + header["params"]["ppm"] * 1e-6)
    print(f"{mod} fe: AGC gain against its mean over slots 8 to 255 (XI XQ YI YQ, FE lag {lag} clocks), "
          f"slots 2 to 7 {np.round(gain[EARLY].mean(axis=0), 3).tolist()}, "
          f"lowest slot {int(np.argmin(gain.mean(axis=1)))} at {gain.mean(axis=1).min():.3f}")

    for name in ("meq", "frm"):
        y, symbols = aligned(run, name, sent, locked)
        rms, counts = radial_per_slot(y, symbols, sent, position, kind)
        early, late = rms[EARLY].mean(), rms[LATE].mean()
        fewest = int(counts[2:].min())
        checker.check(f"{mod} {name} slots 2 to 7", fewest >= MIN_PER_SLOT and early <= LIMIT * late,
                      f"radial error {early:.4f} against {late:.4f} in slots 8 to 255 (ratio {early / late:.3f}, "
                      f"limit {LIMIT}), slots 2 to 15: {' '.join(f'{v:.3f}' for v in rms[2:16])}, "
                      f"fewest payload symbols in a slot {fewest} (at least {MIN_PER_SLOT})")

    # what the excess costs after the framer: erasures and the unerased payload bit error rate
    _, frm_symbols = aligned(run, "frm", sent, locked)
    _, start, erased, llr = read_llr(run, SPC)
    index, pol, sent_index, source = frm_symbols
    inside = (index < len(start) * SPC) & (kind[sent_index] == 0)
    index, pol, sent_index, source = index[inside], pol[inside], sent_index[inside], source[inside]
    gone = erased[index // SPC, pol, index % SPC]
    values = llr[index // SPC, pol, index % SPC, :slot_bits]
    truth = labels[sent_index, source]
    errors = (((values > 0) & (truth == 1)) | ((values < 0) & (truth == 0))).sum(axis=1) + \
        0.5 * (values == 0).sum(axis=1)
    slot = position[sent_index] // SLOT
    for label, slots in (("2 to 7", EARLY), ("8 to 255", LATE)):
        part = np.isin(slot, list(slots))
        kept = part & ~gone
        bits = int(kept.sum()) * slot_bits
        print(f"{mod} llr slots {label}: {int(part.sum())} payload symbols, {gone[part].mean():.2%} erased, "
              f"unerased bit error rate {errors[kept].sum() / max(bits, 1):.3e} on {bits} bits")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mods", default="16qam")
    parser.add_argument("--superframes", type=int, default=32)
    parser.add_argument("--nfft", type=int, default=128)
    parser.add_argument("--clip", type=float, default=0.01, help="fraction of ADC samples clipped")
    parser.add_argument("--name", default="model_slots")
    args = parser.parse_args()
    checker = Checker(args.name)
    for mod in args.mods.split(","):
        run_one(checker, mod, args.superframes, args.nfft, args.clip)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
