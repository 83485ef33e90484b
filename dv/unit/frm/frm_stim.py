#!/usr/bin/env python3
"""Stimulus of the frm test, with its expected beats and status from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

SF = 8192
A16 = 171
D16 = 57
LATENCY = 11
STATUS_DELAY = 9
ST_FRAME = 7


def lfsr_bits(seed, count):
    state = seed
    out = []
    for _ in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        state = ((state << 1) | bit) & 0x1FF
        out.append(bit)
    return np.array(out, dtype=np.int64)


TRAIN = {0: lfsr_bits(0x00E, 128), 1: lfsr_bits(0x05C, 128)}
PILOT = {0: lfsr_bits(0x1FF, 508), 1: lfsr_bits(0x0AA, 508)}


def superframe(pol, rng):
    """Transmitted superframe of one polarization at the 16QAM scale."""
    levels = np.array([-3, -1, 1, 3]) * D16
    sym_i = levels[rng.integers(0, 4, SF)]
    sym_q = levels[rng.integers(0, 4, SF)]
    train = TRAIN[pol]
    sym_i[:64] = np.where(train[0::2] == 1, A16, -A16)
    sym_q[:64] = np.where(train[1::2] == 1, A16, -A16)
    pilot = PILOT[pol]
    sym_i[64::32] = np.where(pilot[0::2] == 1, A16, -A16)
    sym_q[64::32] = np.where(pilot[1::2] == 1, A16, -A16)
    return sym_i, sym_q




def model_run(spc, segments, work):
    """Every segment starts from reset in its own model run; returns the rows of all clocks in order."""
    rows = []
    for number, lines in enumerate(segments):
        rows += refmodel.run("frm", spc, 1, lines, ["restart"], os.path.join(work, f"segment{number}"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    spc = args.spc
    bpf = SF // spc
    rng = np.random.default_rng(args.seed)
    stim, segments = [], [[]]
    beats_at, modes, txs, names = [], [], [], []
    summary = dict(sync_beats=0, unerased_checked=0, fcorr=[], loss=0, degen=0, scenarios=0)
    idle_lanes = " ".join(["0 0"] * (2 * spc))

    def idle(count, rst=0, seq=ST_FRAME):
        for _ in range(count):
            stim.append(f"{rst} 0 {seq} 0 0 0 0 0")
            segments[-1].append(f"0 0 0 0 0 {seq} {idle_lanes}")

    def scenario(name, swap, conj, rot, offsets, ramp=0, superframes=2.5, suspect_rate=0.02,
                 pilot_rate=0.1, degenerate=False, kill_training_from=None, flips=0, noise=6.0):
        """Run one acquisition from reset; offsets are the CPR output frame offsets."""
        idle(16)
        segments.append([])
        idle(4, rst=1)
        idle(4)
        tx = [superframe(0, rng), superframe(1, rng)]
        total = int(superframes * bpf) * spc
        streams = []
        for p in range(2):
            src = 0 if degenerate else (p ^ swap)
            g = np.arange(total)
            pos = (g - offsets[p]) % SF
            sym = tx[src][0][pos] + 1j * tx[src][1][pos]
            if kill_training_from is not None:
                frame_index = (g - offsets[p]) // SF
                bad = (pos < 64) & (frame_index >= kill_training_from)
                sym = np.where(bad, (rng.choice([-3, -1, 1, 3], total) + 1j * rng.choice([-3, -1, 1, 3], total)) * D16, sym)
            if flips:
                # a few wrong quadrants inside every training word
                flip = (pos < 64) & (rng.random(total) < flips / 64)
                sym = np.where(flip, -sym, sym)
            if conj[p]:
                sym = np.conj(sym)
            sym = sym * (1j ** rot[p]) * (1j ** ((ramp * g) % 4))
            sym = sym + noise * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
            streams.append((np.clip(np.rint(sym.real), -512, 511).astype(np.int64),
                            np.clip(np.rint(sym.imag), -512, 511).astype(np.int64), tx[src]))
        beats = total // spc
        expect_pos = None
        for b in range(beats):
            if rng.random() < 0.08:
                idle(int(rng.integers(1, 3)))
            data = np.zeros((2, spc, 2), dtype=np.int64)
            for p in range(2):
                data[p, :, 0] = streams[p][0][b * spc:(b + 1) * spc]
                data[p, :, 1] = streams[p][1][b * spc:(b + 1) * spc]
            suspect = int(rng.random() < suspect_rate)
            mode = int(rng.random() < pilot_rate)
            beat_no = b % bpf
            word = 0
            for idx in range(2 * spc):
                i, q = data[idx // spc, idx % spc]
                word |= ((int(i) & 0x3FF) | ((int(q) & 0x3FF) << 10)) << (20 * idx)
            stim.append(f"0 1 {ST_FRAME} {beat_no} {suspect} {mode} {word:x} 0")
            lanes = " ".join(f"{int(data[idx // spc, idx % spc, 0])} {int(data[idx // spc, idx % spc, 1])}"
                             for idx in range(2 * spc))
            segments[-1].append(f"0 1 {beat_no} {suspect} {mode} {ST_FRAME} {lanes}")
            beats_at.append(len(stim) - 1)
            modes.append(mode)
            clean = ramp == 0 and not degenerate and kill_training_from is None and not flips
            names.append(name)
            txs.append((name, tx, noise) if clean else None)
        summary["scenarios"] += 1
        return expect_pos

    combos = [
        (0, (0, 0), (0, 0)),
        (1, (0, 0), (1, 3)),
        (0, (1, 1), (2, 1)),
        (1, (1, 1), (3, 2)),
        (0, (1, 0), (1, 2)),
        (1, (0, 1), (2, 0)),
        (0, (0, 1), (3, 3)),
        (1, (1, 0), (0, 1)),
    ]
    for n, (swap, conj, rot) in enumerate(combos):
        base = int(rng.integers(0, SF))
        delta = [0, 8, -8, 3, -5, 7, -1, 1][n]
        scenario(f"combo{n}", swap, conj, rot, [base, (base + delta) % SF], pilot_rate=0.0 if n < 4 else 0.1,
                 flips=4 if n == 5 else 0)
    scenario("ramp_plus", 0, (0, 0), (0, 0), [100, 104], ramp=1, superframes=2.3, suspect_rate=0.0)
    scenario("ramp_minus", 1, (1, 0), (2, 0), [5000, 4996], ramp=-1, superframes=2.3, suspect_rate=0.0)
    scenario("loss", 0, (0, 0), (1, 1), [300, 302], superframes=5.3, kill_training_from=2)
    scenario("degenerate", 0, (0, 0), (0, 0), [700, 700], superframes=2.3, degenerate=True)
    idle(20)

    os.makedirs(args.out, exist_ok=True)
    rows = [[int(v) for v in row] for row in model_run(spc, segments, args.out)]
    outs, stats = [], []
    out_rows = [r for r, row in enumerate(rows) if row[0]]
    if len(out_rows) != len(beats_at) or any(o - i != LATENCY for o, i in zip(out_rows, beats_at)):
        raise SystemExit(f"FAIL frm: the model gave {len(out_rows)} beats for {len(beats_at)}, "
                         f"not all {LATENCY} clocks late")
    max_apart = (8 + spc - 1) // spc
    # frame position of every output beat, counted from the first start beat of its scenario
    first_start = {}
    for number, r in enumerate(out_rows):
        if rows[r][1] and names[number] not in first_start:
            first_start[names[number]] = number
    for number, (at, r) in enumerate(zip(beats_at, out_rows)):
        row = rows[r]
        lanes = np.array(row[12:]).reshape(2, spc, 5)
        out = dict(sym=lanes[:, :, 0:2], erase=lanes[:, :, 2], known=lanes[:, :, 3],
                   ref=np.stack([lanes[:, :, 4] & 1, lanes[:, :, 4] >> 1], axis=2), start=row[1])
        # the first beat after reset is built from the empty line register, erased and left undefined
        out["defined"] = not (number == 0 or names[number] != names[number - 1])
        outs.append(out)
        status_row = rows[at + STATUS_DELAY]
        sync, degen, loss, fcorr_valid, fcorr_sign, swap, conj, sync_bits = status_row[2:10]
        status = dict(sync=sync, loss=loss, degen=degen, swap=swap, conj=[conj & 1, conj >> 1],
                      tb_sync=[sync_bits & 1, sync_bits >> 1], offset=status_row[10:12],
                      fcorr=fcorr_sign if fcorr_valid else None)
        stats.append(status)
        if status["fcorr"] is not None:
            summary["fcorr"].append((names[number], status["fcorr"]))
        summary["loss"] += loss
        summary["degen"] += degen
        summary["sync_beats"] += sync

        # the aligned output must be the transmitted frame itself, where every source beat was blind
        if txs[number] is None or names[number] not in first_start:
            continue
        if any(modes[max(0, number - max_apart - 1):number + 1]):
            continue
        position = (number - first_start[names[number]]) % bpf
        name, tx, noise = txs[number]
        for o in range(2):
            for j in range(spc):
                if out["erase"][o, j]:
                    continue
                pos = position * spc + j
                si, sq = out["sym"][o, j]
                ti, tq = tx[o][0][pos], tx[o][1][pos]
                if abs(si - ti) > 6 * noise or abs(sq - tq) > 6 * noise:
                    raise SystemExit(f"FAIL frm {name}: model output symbol {pos} of pol {o} is not the transmitted one")
                summary["unerased_checked"] += 1
    with open(os.path.join(args.out, "frm_stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "frm_expect.txt"), "w") as handle:
        for out in outs:
            data = mask = erase = known = ref = 0
            for o in range(2):
                for j in range(spc):
                    idx = o * spc + j
                    i, q = out["sym"][o, j]
                    data |= ((int(i) & 0x3FF) | ((int(q) & 0x3FF) << 10)) << (20 * idx)
                    if out["defined"]:
                        mask |= 0xFFFFF << (20 * idx)
                    erase |= int(out["erase"][o, j]) << idx
                    known |= int(out["known"][o, j]) << idx
                    ref |= (int(out["ref"][o, j, 0]) | (int(out["ref"][o, j, 1]) << 1)) << (2 * idx)
            handle.write(f"{data:x} {mask:x} {erase:x} {known:x} {ref:x} {out['start']}\n")
    with open(os.path.join(args.out, "frm_status.txt"), "w") as handle:
        for st in stats:
            offset = st["offset"][0] | (st["offset"][1] << 13)
            fcorr = 0 if st["fcorr"] is None else 1
            sign = 0 if st["fcorr"] is None else st["fcorr"]
            handle.write(f"{st['sync']} {st['loss']} {st['degen']} {st['swap']} "
                         f"{st['conj'][0] | (st['conj'][1] << 1)} "
                         f"{st['tb_sync'][0] | (st['tb_sync'][1] << 1)} {offset:x} {fcorr} {sign}\n")
    print(f"frm vectors from the reference model: {len(stim)} clocks, {len(outs)} beats, {summary['scenarios']} scenarios, "
          f"{summary['sync_beats']} beats in sync, {summary['unerased_checked']} unerased symbols "
          f"matched the transmitted frame, corrections {summary['fcorr']}, losses {summary['loss']}, "
          f"degenerate beats {summary['degen']}")
    if summary["loss"] != 1 or summary["degen"] == 0 or summary["sync_beats"] == 0:
        raise SystemExit("FAIL frm: scenario outcome in the reference model not as intended")


if __name__ == "__main__":
    main()
