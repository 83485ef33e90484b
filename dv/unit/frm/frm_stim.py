#!/usr/bin/env python3
"""Stimulus of the frm test, with its expected beats and status from the reference model."""
import argparse
import os
import subprocess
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
ST_SIGNAL = 1
ST_TIMING = 3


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
    summary = dict(sync_beats=0, unerased_checked=0, fcorr=[], loss=0, degen=0, scenarios=0, left_aligned=0)
    idle_lanes = " ".join(["0 0"] * (2 * spc))

    def idle(count, rst=0, seq=ST_FRAME):
        for _ in range(count):
            stim.append(f"{rst} 0 {seq} 0 0 0 0 0")
            segments[-1].append(f"0 0 0 0 0 {seq} {idle_lanes}")

    def scenario(name, swap, conj, rot, offsets, ramp=0, superframes=2.5, suspect_rate=0.02,
                 pilot_rate=0.1, degenerate=False, kill_training_from=None, flips=0, noise=6.0,
                 leave=(), restarts=()):
        """Run one acquisition from reset; offsets are the CPR output frame offsets.
        leave: (beat, count, state) runs of beats presented in another sequencer state;
        restarts: (beat, state) beats presented with acq_restart in that state."""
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
            seq = ST_FRAME
            for first, count, state in leave:
                if first <= b < first + count:
                    seq = state
            acq = 0
            for at, state in restarts:
                if b == at:
                    seq, acq = state, 1
            if rng.random() < 0.08 and not acq:
                idle(int(rng.integers(1, 3)), seq=seq)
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
            stim.append(f"0 1 {seq} {beat_no} {suspect} {mode} {word:x} {acq}")
            lanes = " ".join(f"{int(data[idx // spc, idx % spc, 0])} {int(data[idx // spc, idx % spc, 1])}"
                             for idx in range(2 * spc))
            segments[-1].append(f"{acq} 1 {beat_no} {suspect} {mode} {seq} {lanes}")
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
    # Leaving the frame states and acq_restart while in sync. The beat that the
    # state machines take in the clock they see it still leaves aligned after a
    # leave and erased after a restart. A restart comes in SIGNAL, as ACQ_START
    # gives it, and in FRAME.
    scenario("leave", 1, (0, 1), (1, 3), [2000, 2004], superframes=4.3, suspect_rate=0.0,
             leave=((int(2.2 * bpf), 3, ST_TIMING), (int(4.2 * bpf), 1, ST_SIGNAL)))
    scenario("restart", 0, (1, 0), (3, 0), [6000, 5995], superframes=4.3, suspect_rate=0.0,
             restarts=((int(2.2 * bpf), ST_FRAME), (int(4.2 * bpf), ST_SIGNAL)))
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
        if names[number] == "leave" and not sync and not out["erase"].all():
            summary["left_aligned"] += 1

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
          f"degenerate beats {summary['degen']}, beats aligned after leaving the frame states {summary['left_aligned']}")
    if summary["loss"] != 1 or summary["degen"] == 0 or summary["sync_beats"] == 0 or summary["left_aligned"] == 0:
        raise SystemExit("FAIL frm: scenario outcome in the reference model not as intended")


GRID = {0: 128, 1: 57, 2: 28}
LEVELS = {0: [1], 1: [1, 3], 2: [1, 3, 5, 7]}
CPR_TURN_DELAY = 7
ST_LOCKED = 9
WINDOW = {0: 40, 1: 20, 2: 10}


def superframe_mod(pol, rng, mod):
    """Transmitted superframe of one polarization at the scale of the modulation."""
    grid = GRID[mod]
    levels = np.array([-v for v in LEVELS[mod][::-1]] + LEVELS[mod]) * grid
    corner = LEVELS[mod][-1] * grid
    sym_i = levels[rng.integers(0, len(levels), SF)]
    sym_q = levels[rng.integers(0, len(levels), SF)]
    train, pilot = TRAIN[pol], PILOT[pol]
    sym_i[:64] = np.where(train[0::2] == 1, corner, -corner)
    sym_q[:64] = np.where(train[1::2] == 1, corner, -corner)
    sym_i[64::32] = np.where(pilot[0::2] == 1, corner, -corner)
    sym_q[64::32] = np.where(pilot[1::2] == 1, corner, -corner)
    return sym_i + 1j * sym_q


def run_checks_model(driver, spc, lines, work):
    """One reset-to-end run of the FRM model with its checks and the CPR's turns in the loop."""
    os.makedirs(work, exist_ok=True)
    stim, out = os.path.join(work, "in.txt"), os.path.join(work, "out.txt")
    with open(stim, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    result = subprocess.run([driver, str(spc), stim, out], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"FAIL frm_checks: reference model stopped: {result.stderr.strip()}")
    with open(out) as handle:
        rows = [[int(v) for v in line.split()] for line in handle]
    if len(rows) != len(lines):
        raise SystemExit(f"FAIL frm_checks: reference model gave {len(rows)} lines for {len(lines)} clocks")
    return rows


def pack(values, width):
    word = 0
    for n, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (width * n)
    return word


def checks_main(args):
    """Slip, shift and erasure scenarios for the build with the checks (CHECKS = 1)."""
    spc = args.spc
    bpf = SF // spc
    rng = np.random.default_rng(args.seed)
    driver = args.driver
    noise = 3.0
    limit = 24
    hold = (1311 + spc - 1) // spc

    stim, expect, truth = [], [], []
    outcome = []
    examples = []
    totals = dict(unerased=0, wrong=0, slips=0, requests=0, outputs=0)
    idle_lanes = " ".join(["0 0"] * (2 * spc))

    def scenario(name, mod, swap, conj, rot, offsets, superframes=3.4, seq=ST_FRAME, slips=(), shifts=(),
                 suspect_spans=(), chance=None, no_training=(), changes=(), leave=(), pilot_runs=(), turns=(),
                 jumps=(), forced=(), gains=()):
        """slips: (p, n, pos, turn) turn CPR output p from superframe n, position pos on (counted from
        the offset of the channel in force there); shifts: (p, n, pos, +1 gained or -1 lost);
        suspect_spans: (p, n, first, last) positions whose beats are suspect; chance: (p, n, first_slot,
        count) payload before those pilots made to match them; changes: (beat, swap, conj, rot, offsets)
        channel from that input beat on; leave: (beat, count, state) beats presented in another
        sequencer state; pilot_runs: (first, last) input beats tagged pilot-aided; turns: (p, n, pos,
        turn, mode) known symbols turned on a beat of that mode; jumps: (p, n, pos) symbols of CPR
        output p that carry the CPR's winner-jump flag; forced: (p, n, pos, value) symbols of CPR
        output p whose I is received as exactly that value; gains: (p, ((n, pos, gain), ...)) gain of CPR
        output p, linear between those points and held outside them."""
        tx = [superframe_mod(0, rng, mod), superframe_mod(1, rng, mod)]
        total = int(superframes * bpf) * spc
        beats = total // spc
        phases = [(0, swap, conj, rot, offsets)] + list(changes)
        model_lines, stim_lines = [], []
        # reset first, so that the model's fresh start lines up with it; the
        # design's outputs settle within three clocks of its release
        for _ in range(4):
            stim_lines.append((1, 0, seq, mod, 0, 0, 0, 0))
            model_lines.append(f"0 0 0 0 {seq} {mod} 0 {idle_lanes}")
        for _ in range(8):
            stim_lines.append((0, 0, seq, mod, 0, 0, 0, 0))
            model_lines.append(f"0 0 0 0 {seq} {mod} 0 {idle_lanes}")
        settle = 7

        def phase_of(beat):
            return max(n for n, phase in enumerate(phases) if beat >= phase[0])

        # mode of every input beat
        mode_at = np.zeros(beats, dtype=np.int64)
        for first, last in pilot_runs:
            mode_at[first:last + 1] = 1
        turned = []
        for q, n, pos, turn, mode in turns:
            for number, phase in enumerate(phases):
                at = phase[4][q] + n * SF + pos
                if phase_of(at // spc) == number:
                    turned.append((q, number, at, n * SF + pos, turn, q ^ phase[1]))
                    mode_at[at // spc] = mode

        # stream of every CPR output, with the transmitted index of each symbol (-1: inserted)
        g = np.arange(total)
        phase_at = np.array([phase_of(b) for b in range(beats)]).repeat(spc)
        source, streams, suspect_at = [], [], np.zeros(beats, dtype=bool)
        jump_at = np.zeros((2, total), dtype=bool)
        for q, n, pos in jumps:
            jump_at[q, n * SF + pos + offsets[q]] = True
        turned_truth = [dict(), dict()]
        gain_at = np.ones((2, total))
        for q, points in gains:
            at = [n * SF + pos + offsets[q] for n, pos, _ in points]
            gain_at[q] = np.interp(g, at, [gain for _, _, gain in points])
        for p in range(2):
            blind = np.zeros(total, dtype=complex)
            aided = np.zeros(total, dtype=complex)
            index_all = np.zeros(total, dtype=np.int64)
            for number, (first, swap_n, conj_n, rot_n, offsets_n) in enumerate(phases):
                o = p ^ swap_n
                txo = tx[o]
                if chance is not None and chance[0] == p:
                    # payload next to the pilots made to carry the pilot's quadrant, so that the
                    # shifted stream passes these pilot checks by chance
                    step = next(d for q, n, pos, d in shifts if q == p)
                    for k in range(chance[2], chance[2] + chance[3]):
                        near = 32 * k - step
                        pilot = txo[32 * k]
                        txo[near] = complex(np.sign(pilot.real) * abs(txo[near].real),
                                            np.sign(pilot.imag) * abs(txo[near].imag))
                index = g - offsets_n[p]
                for q, n, pos, step in shifts:
                    if q != p:
                        continue
                    at = n * SF + pos
                    if step > 0:
                        index = np.where(index == at, -(1 << 40), np.where(index > at, index - 1, index))
                    else:
                        index = np.where(index >= at, index + 1, index)
                sym = np.where(index > -(1 << 40), txo[index % SF], (rng.choice([-1, 1], total) * GRID[mod]) * (1 + 1j))
                if no_training:
                    # training words of these superframes sent as random corner points
                    gone = (index % SF < 64) & (index // SF >= no_training[0]) & (index // SF <= no_training[1])
                    corner = LEVELS[mod][-1] * GRID[mod]
                    sym = np.where(gone, corner * (rng.choice([-1, 1], total) + 1j * rng.choice([-1, 1], total)), sym)
                for q, phase, at, a, turn, o_turned in turned:
                    if q == p and phase == number:
                        sym[at] = sym[at] * (1j ** turn)
                        turned_truth[o_turned][a] = turn
                if conj_n[p]:
                    sym = np.conj(sym)
                # a pilot-aided beat has neither the quadrant ambiguity nor the slips of the phase search
                use = phase_at == number
                aided[use] = sym[use]
                sym = sym * (1j ** rot_n[p])
                blind[use] = sym[use]
                index_all[use] = index[use]
            for q, n, pos, turn in slips:
                if q == p:
                    at = n * SF + pos + offsets[p]
                    if phase_of(at // spc) > 0:
                        at = n * SF + pos + phases[phase_of(at // spc)][4][p]
                    blind = np.where(g >= at, blind * (1j ** turn), blind)
            sym = np.where(mode_at.repeat(spc) == 1, aided, blind) * gain_at[p]
            source.append(index_all)
            sym = sym + noise * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
            streams.append((np.clip(np.rint(sym.real), -512, 511).astype(np.int64),
                            np.clip(np.rint(sym.imag), -512, 511).astype(np.int64)))
            for q, n, pos, value in forced:
                if q == p:
                    streams[p][0][n * SF + pos + offsets[p]] = value
            for q, n, first, last in suspect_spans:
                if q == p:
                    lo = (n * SF + first + offsets[p]) // spc
                    hi = (n * SF + last + offsets[p]) // spc
                    suspect_at[lo:hi + 1] = True
        beat_line = []
        for b in range(beats):
            state = seq
            for first, count, other in leave:
                if first <= b < first + count:
                    state = other
            if rng.random() < 0.08:
                for _ in range(int(rng.integers(1, 3))):
                    stim_lines.append((0, 0, state, mod, 0, 0, 0, 0))
                    model_lines.append(f"0 0 0 0 {state} {mod} 0 {idle_lanes}")
            lanes = " ".join(f"{streams[idx // spc][0][b * spc + idx % spc]} {streams[idx // spc][1][b * spc + idx % spc]}"
                             for idx in range(2 * spc))
            jump = pack([int(jump_at[idx // spc, b * spc + idx % spc]) for idx in range(2 * spc)], 1)
            beat_line.append(len(stim_lines))
            stim_lines.append((0, 1, state, mod, b % bpf, int(suspect_at[b]), int(mode_at[b]), jump))
            model_lines.append(f"1 {b % bpf} {int(suspect_at[b])} {int(mode_at[b])} {state} {mod} {jump:x} {lanes}")
        for _ in range(24):
            stim_lines.append((0, 0, seq, mod, 0, 0, 0, 0))
            model_lines.append(f"0 0 0 0 {seq} {mod} 0 {idle_lanes}")

        rows = run_checks_model(driver, spc, model_lines, os.path.join(args.out, name))

        # truth of every output beat: the k-th output is the aligned beat of input beat k
        outputs = 0
        unerased = wrong = 0
        counted = requests = 0
        misaligned_seen = 0
        misaligned_requests = 0
        results = [0, 0, 0, 0]
        request_lines = []
        unerased_in = [0] * len(phases)
        lost = False
        after_loss = 0
        misaligned = 0
        jump_erased = jump_kept = 0
        # unerased symbols at a gain 10 % or more off, and after the last gain change
        scaled_kept = scaled_total = settled_kept = 0
        settled_from = [max((n * SF + pos + offsets[q] for n, pos, _ in points), default=total) for q, points in gains]
        settled_from = min(settled_from, default=total)
        # slots of each output polarization that hold a flag, with the channel of the first phase
        flagged = [set(), set()]
        for q, n, pos in jumps:
            flagged[q ^ swap].add((n * SF + pos) // 32)
        window = WINDOW[mod if mod != 3 else 0]
        for line, ((rst, valid, sq, md, beat, suspect, mode, jump), row) in enumerate(zip(stim_lines, rows)):
            compare = int(line >= settle)
            fed_valid, tag = row[0], row[1]
            fed = row[36:36 + 4 * spc] if fed_valid else [0] * (4 * spc)
            rest_row = row[36 + 4 * spc if fed_valid else 36:]
            data = pack([v for v in fed], 10)
            stim.append(f"{rst} {valid} {sq} {md} {beat} {suspect} {mode} {tag} {data:x} 0 {jump:x}")
            out_valid = row[2]
            counted += bin(row[17]).count("1")
            requests += row[14]
            if row[14]:
                request_lines.append((line, row[15], row[16]))
                # the request's CPR output feeds polarization pol ^ swap of the channel then
                swap_now = row[9]
                if (misaligned >> (row[15] ^ swap_now)) & 1:
                    misaligned_requests += 1
            misaligned = row[18]
            misaligned_seen |= row[18]
            for kind in range(8):
                results[kind % 4] += row[28 + kind]
            lost = lost or row[6] == 1
            status = " ".join(str(v) for v in row[2:12])
            offset = row[12] | (row[13] << 13)
            tail = " ".join(str(v) for v in row[14:28])
            if out_valid:
                lanes = np.array(rest_row).reshape(2 * spc, 5)
                sym = pack([v for lane in lanes for v in lane[0:2]], 10)
                erase = pack(lanes[:, 2], 1)
                known = pack(lanes[:, 3], 1)
                ref = pack(lanes[:, 4], 2)
                mask = 0 if outputs == 0 else (1 << (40 * spc)) - 1
                expect.append(f"{compare} {status} {offset:x} {tail} {sym:x} {mask:x} {erase:x} {known:x} {ref:x}")
                # transmitted symbol and shift of every lane, with the channel of the output's own input beat
                k = outputs
                number = phase_of(k)
                _, swap_k, _, _, offsets_k = phases[number]
                whole = [offsets_k[p] // spc for p in range(2)]
                rest = [offsets_k[p] % spc for p in range(2)]
                late = max(whole)
                shifted, txvals = [], []
                for o in range(2):
                    p = o ^ swap_k
                    for j in range(spc):
                        g_in = (k - 1 - late + whole[p]) * spc + rest[p] + j
                        a = g_in - offsets_k[p]
                        src = source[p][g_in] if 0 <= g_in < total else a
                        shifted.append(int(src != a))
                        value = tx[o][a % SF] * (1j ** turned_truth[o].get(a, 0))
                        txvals += [int(np.rint(value.real)), int(np.rint(value.imag))]
                        # a flag erases its slot and the slot after it (FRM chapter, Winner jumps)
                        near_jump = a // 32 in flagged[o] or a // 32 - 1 in flagged[o]
                        if outputs and near_jump:
                            jump_erased += int(lanes[o * spc + j, 2])
                            jump_kept += int(not lanes[o * spc + j, 2])
                        off = 0 <= g_in < total and abs(gain_at[p][g_in] - 1.0) >= 0.1
                        if outputs:
                            scaled_total += int(off)
                            scaled_kept += int(off and not lanes[o * spc + j, 2])
                            settled_kept += int(g_in >= settled_from and not lanes[o * spc + j, 2])
                        if outputs and not lanes[o * spc + j, 2]:
                            unerased += 1
                            unerased_in[number] += 1
                            after_loss += int(lost)
                            bad = src != a or abs(lanes[o * spc + j, 0] - value.real) > limit or \
                                abs(lanes[o * spc + j, 1] - value.imag) > limit
                            wrong += int(bad)
                            if bad and len(examples) < 4:
                                examples.append(f"{name} output {k} pol {o} superframe {a // SF} position {a % SF} "
                                                f"{'shifted' if src != a else 'turned'}")
                truth.append(f"{pack(shifted, 1):x} {pack(txvals, 10):x} {int(outputs > 0)}")
                outputs += 1
            else:
                expect.append(f"{compare} {status} {offset:x} {tail} 0 0 0 0 0")
        if outputs != beats - hold:
            raise SystemExit(f"FAIL frm_checks {name}: the model gave {outputs} output beats for {beats} input beats")
        totals["unerased"] += unerased
        totals["wrong"] += wrong
        totals["slips"] += counted
        totals["requests"] += requests
        totals["outputs"] += outputs
        outcome.append((name, counted, requests, misaligned_seen, unerased, wrong))
        return dict(counted=counted, requests=requests, misaligned=misaligned_seen, unerased=unerased,
                    jump_erased=jump_erased, jump_kept=jump_kept, scaled_kept=scaled_kept,
                    scaled_total=scaled_total, settled_kept=settled_kept,
                    jump_slots=sum(len(f | {k + 1 for k in f}) for f in flagged),
                    after_loss=after_loss, misaligned_requests=misaligned_requests, results=results,
                    request_lines=request_lines, beat_line=beat_line, unerased_in=unerased_in,
                    turned_aided=sum(int(mode_at[at // spc]) for _, _, at, _, _, _ in turned))

    base = int(rng.integers(200, 900))
    results = {}
    results["slip_pilot"] = scenario("slip_pilot", 1, 0, (0, 0), (1, 0), [base, base + 3],
                                     slips=[(0, 2, 32 * 100 + 1, 1)])
    results["slip_8170"] = scenario("slip_8170", 1, 1, (1, 0), (2, 3), [base + 5, base],
                                    slips=[(1, 2, 8170, 3)])
    results["gained"] = scenario("gained", 0, 0, (0, 0), (0, 2), [base, base + 1], seq=ST_LOCKED,
                                 shifts=[(0, 2, 32 * 60 + 10, 1)])
    results["lost"] = scenario("lost", 2, 1, (0, 1), (3, 1), [base + 2, base], seq=ST_LOCKED,
                               shifts=[(1, 2, 32 * 200 + 17, -1)])
    results["clip"] = scenario("clip", 1, 0, (0, 0), (0, 0), [base, base + 7],
                               slips=[(0, 2, 32 * 150 + 5, 2)], suspect_spans=[(0, 2, 32 * 151 - 3, 32 * 153 + 3)])
    results["chance16"] = scenario("chance16", 1, 0, (0, 0), (1, 1), [base, base + 2],
                                   shifts=[(1, 2, 32 * 80 + 3, 1)], chance=(1, 2, 81, 12))
    results["slip_64qam"] = scenario("slip_64qam", 2, 0, (0, 1), (0, 2), [base + 1, base],
                                     slips=[(1, 2, 32 * 120 + 1, 2)])
    results["resync"] = scenario("resync", 1, 1, (1, 1), (3, 1), [base + 4, base], superframes=7.0,
                                 slips=[(0, 1, 32 * 50 + 1, 1)], no_training=(2, 4))
    # Swap and conjugation change across two resyncs. The slip of output 1 in
    # superframe 1 comes before the first release, so its request waits and the
    # restart drops it; output 0 then feeds the conjugated Y, and output 1 the
    # conjugated X after the second change.
    swap_leave = [((SF + base + 32 * 16) // spc, 3, ST_TIMING), (int(3.6 * bpf), 3, ST_TIMING)]
    results["swap_conj"] = scenario("swap_conj", 1, 0, (0, 0), (1, 0), [base + 2, base], superframes=5.8,
                                    leave=swap_leave,
                                    changes=[(swap_leave[0][0], 1, (1, 0), (2, 3), [base + 2, base]),
                                             (swap_leave[1][0], 0, (0, 1), (3, 1), [base + 1, base + 5])],
                                    slips=[(1, 1, 32 * 5 + 1, 1), (0, 3, 32 * 60 + 1, 3), (1, 5, 32 * 100 + 1, 1)])
    # Pilot-aided beats: a run over a training word, and known symbols turned on
    # pilot-aided beats (two pilots in a row, and a blind turn followed by a
    # pilot-aided one), which count bad and never as a slip.
    results["pilot_aided"] = scenario("pilot_aided", 0, 1, (0, 1), (2, 1), [base + 3, base], superframes=3.4,
                                      pilot_runs=[(int(1.3 * bpf), int(2.45 * bpf))],
                                      turns=[(0, 2, 32 * 100, 1, 1), (0, 2, 32 * 101, 1, 1), (1, 2, 32 * 151, 3, 0),
                                             (1, 2, 32 * 152, 3, 1)])
    # Winner jumps of the CPR: at the last symbol of a slot, on a pilot, two in neighbouring
    # slots, and at the end of a superframe, where the next slot is the training word.
    results["jumps"] = scenario("jumps", 1, 1, (0, 1), (1, 2), [base + 1, base + 6],
                                jumps=[(0, 2, 32 * 40 + 31), (0, 2, 32 * 90), (1, 2, 32 * 120 + 17),
                                       (1, 2, 32 * 121 + 5), (0, 2, 32 * 255 + 31)])
    # A slip of a half turn before the first release, whose request waits, so
    # that the pilots after it are checked under a correction of 2 against a tag
    # of 0. Two of them arrive with I exactly 0, which lands on the other side
    # of an axis when turned and must be checked as the turned symbol. A payload
    # symbol at -512 before the slip meets the rotation of 3 alone, which must
    # not negate it.
    results["axis"] = scenario("axis", 1, 0, (0, 0), (3, 0), [base + 2, base],
                               slips=[(0, 1, 32 * 5 + 1, 2)],
                               forced=[(0, 1, 32 * 12, 0), (0, 1, 32 * 15, 0), (0, 1, 32 * 4 + 7, -512)])
    # Offsets below P put superframe beat 0 at input beat 0, so the beats aligned
    # out of sync carry the numbers that the hold predicts for them once the frame
    # is in sync again. The slip of the conjugated output 0 is requested before the
    # frame states are left, so that the new sync's correction of X differs from
    # the tag of those beats, which must still leave as the output stage gave them.
    low_leave = [(int(2.5 * bpf), 3, ST_TIMING)]
    results["low_offset"] = scenario("low_offset", 1, 0, (1, 0), (0, 1), [2, 0], superframes=5.0,
                                     leave=low_leave, slips=[(0, 2, 32 * 20 + 1, 1)])
    # Scale changes of the CPR output: a step down and back up on one output and a
    # step up on the other (16QAM), then a slow sag that stays down and a short
    # burst (64QAM). No symbol 10 % or more off may leave unerased.
    results["scale_step"] = scenario("scale_step", 1, 0, (0, 0), (0, 1), [base + 1, base], superframes=3.8,
                                     gains=[(0, ((2, 32 * 60 + 7, 1.0), (2, 32 * 60 + 8, 0.85), (2, 32 * 140, 0.85),
                                                 (2, 32 * 140 + 1, 1.0))),
                                            (1, ((2, 32 * 180 + 20, 1.0), (2, 32 * 180 + 21, 1.15),
                                                 (2, 32 * 220, 1.15), (2, 32 * 220 + 1, 1.0)))])
    results["scale_sag"] = scenario("scale_sag", 2, 1, (0, 1), (1, 0), [base, base + 4], superframes=3.8,
                                    gains=[(1, ((2, 32 * 20, 1.0), (2, 32 * 120, 0.85))),
                                           (0, ((2, 32 * 200, 1.0), (2, 32 * 200 + 1, 0.7), (2, 32 * 203, 0.7),
                                                (2, 32 * 203 + 1, 1.0)))])

    with open(os.path.join(args.out, "frm_stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "frm_expect.txt"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
    with open(os.path.join(args.out, "frm_truth.txt"), "w") as handle:
        handle.write("\n".join(truth) + "\n")
    for name, counted, requests, misaligned, unerased, wrong in outcome:
        print(f"frm_checks {name}: slips counted {counted}, turn requests {requests}, misaligned flags {misaligned:02b}, "
              f"{unerased} unerased symbols, {wrong} of them on a slipped or shifted stretch, "
              f"{results[name]['misaligned_requests']} requests from a misaligned polarization")
    print(f"frm_checks vectors from the reference model: {len(stim)} clocks, {totals['outputs']} output beats, "
          f"{totals['unerased']} unerased symbols, {totals['wrong']} wrong, {totals['slips']} slips counted, "
          f"{totals['requests']} turn requests")
    print(f"frm_checks resync: {results['resync']['after_loss']} unerased symbols after the loss of sync")
    swapped = results["swap_conj"]
    print(f"frm_checks swap_conj: requests (clock, output, turn) {swapped['request_lines']}, "
          f"unerased symbols per channel {swapped['unerased_in']}")
    aided = results["pilot_aided"]
    print(f"frm_checks pilot_aided: slot checks none/good/turn/bad {aided['results']}")
    jumped = results["jumps"]
    print(f"frm_checks jumps: {jumped['jump_erased']} symbols erased in the flagged slots and the slots after them, "
          f"{jumped['jump_kept']} left unerased there, {jumped['jump_slots']} slots")
    for name in ("scale_step", "scale_sag"):
        print(f"frm_checks {name}: {results[name]['scaled_kept']} of {results[name]['scaled_total']} symbols 10 % or "
              f"more off the scale left unerased, {results[name]['settled_kept']} unerased after the last change")
    for line in examples:
        print(f"frm_checks wrong unerased symbol: {line}")
    failures = []
    for name in ("slip_pilot", "slip_8170", "clip", "slip_64qam", "resync", "low_offset", "axis"):
        if results[name]["counted"] < 1 or results[name]["requests"] < 1:
            failures.append(f"{name} confirmed no slip")
    for name in ("gained", "lost", "chance16"):
        if not results[name]["misaligned"]:
            failures.append(f"{name} never flagged a polarization misaligned")
    for name in results:
        if results[name]["unerased"] < 10000:
            failures.append(f"{name} released only {results[name]['unerased']} symbols")
        if results[name]["misaligned_requests"]:
            failures.append(f"{name} sent {results[name]['misaligned_requests']} requests from a misaligned polarization")
    if results["resync"]["after_loss"] < 3000:
        failures.append(f"resync released {results['resync']['after_loss']} symbols after the loss of sync")
    # the first slip waits for a release and is dropped by the first resync; the
    # others leave on the CPR output that feeds the slipped polarization then
    leaves = [swapped["beat_line"][first] for first, _, _ in swap_leave]
    wanted = [(0, 0), (1, 0, 3), (1, 1, 1)]
    got = [sum(1 for line, pol, turn in swapped["request_lines"] if line < leaves[0]),
           [(pol, turn) for line, pol, turn in swapped["request_lines"] if leaves[0] <= line < leaves[1]],
           [(pol, turn) for line, pol, turn in swapped["request_lines"] if line >= leaves[1]]]
    if got != [0, [wanted[1][1:]], [wanted[2][1:]]]:
        failures.append(f"swap_conj requests {got}, expected none, then turn 3 on output 0, then turn 1 on output 1")
    if min(swapped["unerased_in"][1:]) < 3000:
        failures.append(f"swap_conj released {swapped['unerased_in']} symbols per channel")
    if aided["results"][3] != aided["turned_aided"] or aided["counted"] or aided["requests"]:
        failures.append(f"pilot_aided: {aided['results'][3]} bad checks for {aided['turned_aided']} turned known "
                        f"symbols on pilot-aided beats, {aided['counted']} slips, {aided['requests']} requests")
    if jumped["jump_kept"] or jumped["jump_erased"] != 32 * jumped["jump_slots"]:
        failures.append(f"jumps: {jumped['jump_kept']} symbols unerased in a flagged slot or the slot after it, "
                        f"{jumped['jump_erased']} erased in {jumped['jump_slots']} slots")
    for name in ("scale_step", "scale_sag"):
        if results[name]["scaled_kept"] or not results[name]["scaled_total"]:
            failures.append(f"{name}: {results[name]['scaled_kept']} of {results[name]['scaled_total']} symbols 10 % "
                            f"or more off the scale left unerased")
    if results["scale_step"]["settled_kept"] < 3000:
        failures.append(f"scale_step released {results['scale_step']['settled_kept']} symbols after the scale came back")
    if totals["wrong"]:
        failures.append(f"{totals['wrong']} unerased symbols on slipped or shifted stretches in the model")
    if failures:
        raise SystemExit("FAIL frm_checks: " + "; ".join(failures))


if __name__ == "__main__":
    if "--checks" in sys.argv:
        parser = argparse.ArgumentParser()
        parser.add_argument("--checks", action="store_true")
        parser.add_argument("--spc", type=int, default=8)
        parser.add_argument("--seed", type=int, default=1)
        parser.add_argument("--driver", required=True)
        parser.add_argument("--out", required=True)
        checks_main(parser.parse_args())
    else:
        main()
