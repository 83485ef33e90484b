#!/usr/bin/env python3
"""FRM model: sync, swap, conjugation, quadrant, per-output delay, alignment and erasure from the chapter."""
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

SF = 8192
BEATS_SF = SF // SPC
D, A = 57, 171
LATENCY = 11
FRAME_STATE = 7


def lfsr(seed, count):
    reg, out = seed, []
    for _ in range(2 * count):
        bit = ((reg >> 8) ^ (reg >> 4)) & 1
        reg = ((reg << 1) | bit) & 0x1FF
        out.append(bit)
    return [(out[2 * n], out[2 * n + 1]) for n in range(count)]


def transmitted(rng, count):
    """Two polarizations of 16QAM superframes from position 0, with small integer noise."""
    seqs = {0: (lfsr(0x00E, 64), lfsr(0x1FF, 254)), 1: (lfsr(0x05C, 64), lfsr(0x0AA, 254))}
    tx = np.zeros((2, count), complex)
    for pol in range(2):
        train, pilots = seqs[pol]
        for n in range(count):
            pos = n % SF
            if pos < 64 or pos % 32 == 0:
                bi, bq = train[pos] if pos < 64 else pilots[pos // 32 - 2]
                tx[pol, n] = complex(A if bi else -A, A if bq else -A)
            else:
                tx[pol, n] = complex(rng.choice([-171, -57, 57, 171]), rng.choice([-171, -57, 57, 171]))
        tx[pol] += rng.integers(-6, 7, count) + 1j * rng.integers(-6, 7, count)
    return tx, seqs


def build(rng, tx, start, delay, ramp=False, suspect_beats=()):
    """CPR outputs: 0 carries Y turned by +pi/2, 1 carries conjugated X turned by pi and delayed."""
    beats = (tx.shape[1] - start - 16) // SPC
    out0 = tx[1, start:start + beats * SPC] * 1j
    out1 = np.conj(tx[0, start - delay:start - delay + beats * SPC]) * -1
    if ramp:
        out0 = out0 * (1j ** np.arange(len(out0)))
    rows, arrivals = [], []
    b = 0
    while b < beats:
        if rng.random() < 0.1:
            rows.append("0 0 0 0 %d " % FRAME_STATE + " ".join(["0 0"] * 2 * SPC))
            continue
        fields = [1, b % BEATS_SF, int(b in suspect_beats), 0, FRAME_STATE]
        for sig in (out0, out1):
            for v in sig[b * SPC:(b + 1) * SPC]:
                fields += [int(v.real), int(v.imag)]
        rows.append(" ".join(str(v) for v in fields))
        arrivals.append(len(rows) - 1)
        b += 1
    rows += ["0 0 0 0 %d " % FRAME_STATE + " ".join(["0 0"] * 2 * SPC)] * (LATENCY + 2)
    return rows, arrivals


def parse(out):
    beats = []
    for clock, row in enumerate(out):
        if row[0] != "1":
            continue
        values = np.array([int(float(v)) for v in row[12:]]).reshape(-1, 5)
        beats.append({"clock": clock, "start": int(row[1]), "sync": int(row[2]), "sym": values[:, 0] + 1j * values[:, 1],
                      "erase": values[:, 2], "known": values[:, 3], "ref": values[:, 4]})
    return beats


def main():
    checker = Checker("model_frm")
    rng = np.random.default_rng(90)
    tx, seqs = transmitted(rng, 4 * SF)
    start, delay = 5000, 3
    suspect_beats = {3 * BEATS_SF - 20, 3 * BEATS_SF + 5}
    rows, arrivals = build(rng, tx, start, delay, suspect_beats=suspect_beats)
    out = run_unit("frm", 1, rows, "frm")
    beats = parse(out)

    checker.check("frm latency", [b["clock"] for b in beats] == [a + LATENCY for a in arrivals],
                  f"{len(beats)} output beats at input + {LATENCY}")

    sync = [int(r[2]) for r in out]
    rise = next((c for c, s in enumerate(sync) if s), None)
    # second training word of output 1 (the later one) ends at input symbol 2 * 8192 - start + delay + 63
    second = (2 * SF - start + delay + 63) // SPC
    checker.check("frm sync", rise is not None and arrivals[second] + 9 <= rise <= arrivals[second + 1] + 9
                  and all(sync[rise:]),
                  f"frm_sync from clock {rise}, second training word in beat {second} at clock {arrivals[second]}")
    last = out[-1]
    checker.check("frm timebase", last[7] == "1" and last[8] == "2" and last[9] == "3",
                  f"swap {last[7]}, conj {last[8]}, sync bits {last[9]}, offsets {last[10]} {last[11]}")

    before = [b for b in beats if not b["sync"]]
    checker.check("frm erased before sync", all(b["erase"].all() and not b["known"].any() and not b["start"]
                                                for b in before), f"{len(before)} beats before sync all erased")

    # aligned output against the transmitted symbols
    synced = [b for b in beats if b["sync"]]
    first_start = next((k for k, b in enumerate(synced) if b["start"]), None)
    mismatches = [0, 0]
    flag_errors = erased = 0
    checked = [0, 0]
    if first_start is not None:
        frame = (start // SF) + 2
        # the frame is found from Y, which arrives plain on CPR output 0
        candidates = [f for f in range(4) if np.array_equal(synced[first_start]["sym"][SPC:], tx[1, f * SF:f * SF + SPC])]
        frame = candidates[0] if candidates else None
    if first_start is None or frame is None:
        checker.check("frm aligned", False, "no frame-start beat matches a transmitted superframe start")
        return checker.finish()
    for k in range(first_start, len(synced)):
        b = synced[k]
        base = frame * SF + (k - first_start) * SPC
        for pol in range(2):
            for j in range(SPC):
                idx = pol * SPC + j
                pos = (base + j) % SF
                known = pos < 64 or pos % 32 == 0
                ref = 0
                if known:
                    bi, bq = seqs[pol][0][pos] if pos < 64 else seqs[pol][1][pos // 32 - 2]
                    ref = (0 if bi else 1) | (0 if bq else 2)
                if b["known"][idx] != known or b["ref"][idx] != ref or b["start"] != int(base % SF == 0):
                    flag_errors += 1
                if b["erase"][idx]:
                    erased += 1
                    continue
                if base + j < tx.shape[1] and b["sym"][idx] != tx[pol, base + j]:
                    mismatches[pol] += 1
                checked[pol] += 1
    checker.check("frm aligned Y", mismatches[1] == 0 and checked[1] > 0,
                  f"{mismatches[1]} of {checked[1]} unerased Y symbols (plain, turned) differ from the transmitted")
    checker.check("frm aligned X", mismatches[0] == 0 and checked[0] > 0,
                  f"{mismatches[0]} of {checked[0]} unerased X symbols (conjugated, turned) differ from the transmitted")
    checker.check("frm known flags", flag_errors == 0, f"{flag_errors} known, reference or start flags wrong")
    want = len(suspect_beats) * 2 * SPC
    checker.check("frm suspect erased", erased == want,
                  f"{erased} symbols erased after sync, {want} from {len(suspect_beats)} suspect input beats")

    # extra pi/2 per symbol on output 0 asks for +Rs/4 once per hold-off
    rows, arrivals = build(rng, tx, start, delay, ramp=True)
    out = run_unit("frm", 1, rows, "frm_ramp")
    pulses = [(c, int(r[6])) for c, r in enumerate(out) if r[5] == "1"]
    spaced = all(b[0] - a[0] >= BEATS_SF for a, b in zip(pulses, pulses[1:]))
    checker.check("frm ramp", len(pulses) >= 1 and all(s == 0 for _, s in pulses) and spaced,
                  f"{len(pulses)} correction pulses, signs {sorted({s for _, s in pulses})}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
