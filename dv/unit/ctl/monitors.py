#!/usr/bin/env python3
"""Accuracy of SNR_EST, FO_EST, CD_EST and DGD_EST on a channel vector, from the reference model's register reads."""
import argparse
import json
import math
import sys

import numpy as np

A_STATUS, A_SNR, A_FO, A_CD, A_DGD = 0x004, 0x100, 0x104, 0x108, 0x10C
LOCKED = 9
SUPERFRAME = 8192


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def load_monitors(path):
    reads, beats = [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            if fields[0] == "R":
                reads.append(tuple(int(v) for v in fields[1:5]))
            elif fields[0] == "F":
                values = [int(v) for v in fields[3:]]
                beats.append((int(fields[1]), int(fields[2]),
                              np.array(values[0::2]) + 1j * np.array(values[1::2])))
    return reads, beats


def load_truth(path, grid):
    """Superframe positions, symbol kinds and the transmitted symbols of X and Y (levels times the grid step)."""
    data = np.loadtxt(path, usecols=(1, 2, 3, 4, 5, 6), dtype=np.int64)
    pos, kind = data[:, 0], data[:, 1]
    keep = pos >= 0
    x = (data[keep, 2] + 1j * data[keep, 3]) * grid
    y = (data[keep, 4] + 1j * data[keep, 5]) * grid
    return pos[keep], kind[keep], x, y


def latched_sets(reads):
    """Each STATUS read with the four monitor reads after it: (clock, state, snr, fo, dgd, cd)."""
    sets = []
    for i, (clock, state, address, data) in enumerate(reads):
        if address != A_STATUS or i + 4 >= len(reads):
            continue
        following = {a: d for _, _, a, d in reads[i + 1:i + 5]}
        if set(following) != {A_SNR, A_FO, A_CD, A_DGD}:
            continue
        sets.append((clock, (data >> 8) & 15, following[A_SNR], signed(following[A_FO], 32),
                     following[A_DGD], signed(following[A_CD], 32)))
    return sets


def superframes(beats, spc):
    """Framer output superframes as (start clock, X symbols, Y symbols), from the start flags."""
    starts = [i for i, (_, start, _) in enumerate(beats) if start]
    frames = []
    for a, b in zip(starts, starts[1:]):
        chunk = [sym for _, _, sym in beats[a:b]]
        if len(chunk) * spc != SUPERFRAME:
            continue
        x = np.concatenate([sym[:spc] for sym in chunk])
        y = np.concatenate([sym[spc:] for sym in chunk])
        frames.append((beats[a][0], beats[b][0], x, y))
    return frames


def true_snr(received, sent, payload):
    """Es/N0 in dB of the received symbols against the transmitted ones, with a real gain fitted."""
    gain = np.real(np.vdot(sent, received)) / np.real(np.vdot(sent, sent))
    error = received - gain * sent
    es = gain ** 2 * np.mean(np.abs(sent[payload]) ** 2)
    return 10 * math.log10(es / np.mean(np.abs(error) ** 2)), gain


def turned(received, sent, block=512):
    """True when a block of the superframe is turned against the rest, as after a slip."""
    gains = [np.vdot(sent[b:b + block], received[b:b + block]) / np.vdot(sent[b:b + block], sent[b:b + block])
             for b in range(0, len(sent), block)]
    return any(abs(np.angle(g)) > math.radians(20) for g in gains)


def corner_snr(received, sent, known, ratio_db):
    """The demapper's two monitor words from the known corner symbols, in floating point, and the SNR
    that the control chapter's formula makes of them, with the amplitude fitted from the two words."""
    power = np.mean(np.abs(received[known]) ** 2) / 2
    noise = np.mean(np.abs(received[known] - sent[known]) ** 2) / 2
    if power <= noise:
        return power, noise, -128.0
    corner = np.mean(np.abs(sent[known]) ** 2) / 2
    fit = power - noise + corner
    rest = max(4 * corner * power - fit ** 2, 1e-9)
    return power, noise, 10 * math.log10(fit ** 2 / rest) + ratio_db


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vec", required=True)
    parser.add_argument("--case", default="case", help="channel case, for the check names")
    parser.add_argument("--monitors", required=True)
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--fo-limit", type=float, required=True, help="FO_EST limit in LSB at LOCKED")
    parser.add_argument("--snr-limit", type=float, default=None,
                        help="SNR_EST against the formula on the known corners in floating point, dB")
    parser.add_argument("--snr-es-limit", type=float, default=None,
                        help="mean SNR_EST against the framer output's Es/N0 over the superframes without slips, dB")
    parser.add_argument("--dgd-limit", type=float, default=None, help="mean DGD_EST in LOCKED against the channel, symbols")
    args = parser.parse_args()

    header = json.load(open(f"{args.vec}/header.json"))
    params = header["params"]
    fo_true = params["fo"] / header["baud"] * 2 ** 20
    reads, beats = load_monitors(args.monitors)
    sets = latched_sets(reads)
    failures = []
    locked = [s for s in sets if s[1] == LOCKED]
    if not locked:
        print(f"FAIL ctl_monitors.{args.case}.locked: the model never read LOCKED")
        return 1
    lock_clock = locked[0][0]

    # FO_EST at the read that saw LOCKED, and at every later read
    fo_errors = [s[3] - fo_true for s in locked]
    print(f"channel offset {params['fo'] / 1e6:.1f} MHz = {fo_true:.0f} LSB; LOCKED seen at clock {lock_clock}")
    print(f"FO_EST at LOCKED {locked[0][3]}, error {fo_errors[0]:+.0f} LSB; over {len(fo_errors)} reads in LOCKED "
          f"mean {np.mean(fo_errors):+.0f}, rms {np.sqrt(np.mean(np.square(fo_errors))):.0f}, "
          f"largest {max(fo_errors, key=abs):+.0f} LSB")
    if abs(fo_errors[0]) > args.fo_limit:
        failures.append(("fo", f"FO_EST error {fo_errors[0]:+.0f} LSB at LOCKED, limit {args.fo_limit:.0f}"))

    # SNR_EST at the read that saw LOCKED holds a measure on both polarizations
    first = locked[0][2]
    print(f"SNR_EST at LOCKED {first:08x}: X {signed(first, 16) / 256:.2f} dB, Y {signed(first >> 16, 16) / 256:.2f} dB")
    if (first & 0xFFFF) == 0x8000 or (first >> 16) == 0x8000:
        failures.append(("snr_locked", f"SNR_EST {first:08x} at LOCKED holds no measure"))

    # CD_EST at LOCKED against the channel's span, reported only: it is the span of the active bank
    print(f"CD_EST at LOCKED {locked[0][5]}, channel span {round(params.get('cd', 0.0) * 8)} (1/8 symbol)")

    # SNR_EST of every superframe after LOCKED against the formula on the known corners, and
    # against the framer output's Es/N0 where neither it nor the superframe before has a slip (the
    # framer turns a training word with the rotation of the superframe before)
    pos, kind, tx_x, tx_y = load_truth(f"{args.vec}/truth.txt", header["grid_step"])
    starts = np.flatnonzero(pos == 0)
    ratio = {"qpsk": 0.0, "16qam": 10 * math.log10(5 / 9), "64qam": 10 * math.log10(3 / 7)}[header["modulation"]]
    checked, worst, clean = 0, 0.0, []
    before_slipped = True
    for start, end, rx_x, rx_y in superframes(beats, args.spc) if args.snr_limit is not None else []:
        best = None
        for k in starts:
            if k + SUPERFRAME > len(tx_x):
                break
            for swap in (False, True):
                sx, sy = (tx_y, tx_x) if swap else (tx_x, tx_y)
                score = abs(np.vdot(sx[k:k + SUPERFRAME], rx_x)) + abs(np.vdot(sy[k:k + SUPERFRAME], rx_y))
                if best is None or score > best[0]:
                    best = (score, k, swap)
        _, k, swap = best
        sx, sy = (tx_y, tx_x) if swap else (tx_x, tx_y)
        sent = (sx[k:k + SUPERFRAME], sy[k:k + SUPERFRAME])
        slipped = turned(rx_x, sent[0]) or turned(rx_y, sent[1])
        slip_before, before_slipped = before_slipped, slipped
        # the demapper reports a superframe 32 beats into the next one, and the next STATUS read latches it
        report = [s for s in sets if s[0] >= end + 80]
        if start < lock_clock or not report or report[0][0] > end + SUPERFRAME // args.spc:
            continue
        word = report[0][2]
        known = (kind[k:k + SUPERFRAME] == 1) | (kind[k:k + SUPERFRAME] == 2)
        for pol, rx in enumerate((rx_x, rx_y)):
            _, _, formula = corner_snr(rx, sent[pol], known, ratio)
            half = (word >> (16 * pol)) & 0xFFFF
            estimate = signed(half, 16) / 256
            error = 0.0 if formula == -128.0 and half == 0x8000 else estimate - formula
            worst = max(worst, abs(error))
            if abs(error) > args.snr_limit:
                failures.append(("snr_formula", f"SNR_EST {'XY'[pol]} {estimate:.2f} dB for the superframe from "
                                                f"clock {start}, formula {formula:.2f} dB"))
            if not slipped and not slip_before and half != 0x8000:
                snr, gain = true_snr(rx, sent[pol], kind[k:k + SUPERFRAME] == 0)
                clean.append((estimate - snr, f"{'XY'[pol]} {estimate:.2f} dB against {snr:.2f} dB "
                                              f"({estimate - snr:+.2f}, amplitude {gain:.3f})"))
        checked += 1
    if args.snr_limit is not None:
        print(f"SNR_EST of {checked} superframes after LOCKED within {worst:.2f} dB of its formula on the known "
              f"corners in floating point")
        for _, line in clean[:2]:
            print(f"  without slips, framer output Es/N0: {line}")
        if not checked:
            failures.append(("snr_formula", "no superframe after LOCKED to check SNR_EST on"))
        if clean:
            differences = [d for d, _ in clean]
            mean = float(np.mean(differences))
            print(f"SNR_EST against the framer output's Es/N0 over {len(clean)} superframes and polarizations without "
                  f"slips: mean {mean:+.2f} dB, from {min(differences):+.2f} to {max(differences):+.2f} dB")
            if args.snr_es_limit is not None and abs(mean) > args.snr_es_limit:
                failures.append(("snr_es", f"SNR_EST {mean:+.2f} dB from the Es/N0 on average, "
                                           f"limit {args.snr_es_limit}"))
        elif args.snr_es_limit is not None:
            failures.append(("snr_es", "no superframe without slips to compare SNR_EST with the Es/N0"))

    # DGD_EST in LOCKED against the channel's DGD
    dgd = [s[4] / 256 for s in locked]
    print(f"DGD_EST in LOCKED over {len(dgd)} reads: mean {np.mean(dgd):.3f}, min {min(dgd):.3f}, "
          f"max {max(dgd):.3f} symbols; channel DGD {params['dgd']:.3f} symbols, axes at "
          f"{params['sop_angle']:.1f} degrees")
    if args.dgd_limit is not None and abs(np.mean(dgd) - params["dgd"]) > args.dgd_limit:
        failures.append(("dgd", f"DGD_EST mean {np.mean(dgd):.3f} symbols, channel {params['dgd']:.3f}, "
                                f"limit {args.dgd_limit}"))

    for _, line in failures:
        print("  " + line)
    # one line per failed check, the first problem of each kind
    for kind in dict.fromkeys(kind for kind, _ in failures):
        print(f"FAIL ctl_monitors.{args.case}.{kind}: " + next(text for k, text in failures if k == kind))
    if not failures:
        print("PASS ctl_monitors")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
