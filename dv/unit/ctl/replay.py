#!/usr/bin/env python3
"""Replays a ctl_unit trace through the reference model, compares every clock and counts the stimulus coverage."""
import argparse
import os
import subprocess
import sys

OUTPUTS = ("prdata", "pready", "pslverr", "irq", "seq_state", "force_erase", "acq_restart", "clip_clear", "cfg_mod",
           "cfg_pilots", "cfg_cd_mode", "cfg_cd_span", "cfg_cd_range", "cfg_skew", "cfg_los_level", "cfg_tone_thr",
           "cfg_foe_len", "cfg_pa_len", "cfg_recentre_en", "cfg_reseed_en", "cfg_track_en", "cfg_wj_en", "cfg_wj_thr")
INPUTS = ("rst_n", "psel", "penable", "pwrite", "paddr", "pwdata", "flags", "fo_est", "cd_est", "mon_valid",
          "sig_pow", "noise_var", "clip0", "clip1", "clip2", "clip3", "dq_valid", "dq_level", "pa_mode",
          "tb_offset0", "tb_offset1")
FLAG_BITS = ("los", "fe_settled", "cd_done", "cd_fail", "tim_lock", "tim_loss", "eq_conv", "fo_done", "frm_sync",
             "frm_loss", "frm_degen", "slip_x", "gb_overflow", "slip_y", "tap_limit", "reseed_event")

IDLE, SIGNAL, CD_SCAN, TIMING, EQ_CMA, FO_COARSE, EQ_RDE, FRAME, EQ_DD, LOCKED = range(10)
NAMES = ("IDLE", "SIGNAL", "CD_SCAN", "TIMING", "EQ_CMA", "FO_COARSE", "EQ_RDE", "FRAME", "EQ_DD", "LOCKED")
CAUSES = ("NONE", "TIMEOUT", "LOS", "TIMING", "OVERFLOW", "FRAME", "CD_FAIL", "STOP", "QUALITY")
# sequencer flags that the model reports for the coming edge (coverage only)
F_QUALITY, F_TIMEOUT, F_HELD, F_READY = 1, 2, 4, 8

A_BUILD, A_STATUS, A_ACQ, A_INT_STATUS, A_INT_ENABLE = 0x000, 0x004, 0x008, 0x00C, 0x010
A_MODE, A_CD_CTRL, A_CD_SPAN, A_SKEW = 0x020, 0x024, 0x028, 0x02C
A_SNR, A_FO, A_CD_EST, A_DGD, A_SLIP, A_RETRY, A_RESEED = 0x100, 0x104, 0x108, 0x10C, 0x110, 0x114, 0x118
A_DQ_THR, A_DQ_WIN, A_CPR_CTRL, A_DQ_CNT, A_PA_LEN, A_EQ_CTRL = 0x04C, 0x050, 0x054, 0x11C, 0x03C, 0x048
A_CLIP = (0x120, 0x124, 0x128, 0x12C)
A_SNAP_CTRL, A_SNAP_ADDR, A_SNAP_DATA = 0x200, 0x204, 0x208
SHADOWED = (0x020, 0x024, 0x028, 0x02C, 0x030, 0x034, 0x038, 0x03C, 0x040, 0x044, 0x048, 0x04C, 0x050, 0x054)
TIMEOUTS = tuple(0x080 + 4 * s for s in range(SIGNAL, LOCKED))


def register_map(cdc, snap):
    """Readable and writable registers of the build, and the read-only ones."""
    writable = {A_ACQ, A_INT_STATUS, A_INT_ENABLE, *SHADOWED, *TIMEOUTS}
    readonly = {A_BUILD, A_STATUS, A_SNR, A_FO, A_CD_EST, A_DGD, A_SLIP, A_RETRY, A_RESEED, A_DQ_CNT, *A_CLIP}
    if snap:
        writable |= {A_SNAP_CTRL, A_SNAP_ADDR}
        readonly |= {A_SNAP_DATA}
    absent = set()
    if not cdc:
        absent = {A_CD_CTRL, A_CD_SPAN, A_CD_EST, 0x088}
    if not snap:
        absent |= {A_SNAP_CTRL, A_SNAP_ADDR, A_SNAP_DATA}
    return writable - absent, readonly - absent, absent


def parse(trace):
    rows = []
    with open(trace) as handle:
        for number, line in enumerate(handle):
            parts = line.split("|")
            if len(parts) != 7:
                raise SystemExit(f"FAIL ctl replay: trace line {number} has {len(parts)} fields, not 7")
            inputs = dict(zip(INPUTS, (int(v) for v in parts[0].split())))
            if len(inputs) != len(INPUTS):
                raise SystemExit(f"FAIL ctl replay: trace line {number} has a short input field")
            outputs = [int(v) for v in parts[5].split()]
            if len(outputs) != len(OUTPUTS):
                raise SystemExit(f"FAIL ctl replay: trace line {number} has a short output field")
            cover = [int(v) for v in parts[6].split()]
            rows.append((inputs, dict(zip(OUTPUTS, outputs)), cover,
                         tuple(parts[k].strip() != "-" for k in (2, 3, 4))))
    return rows


def step_model(stepper, trace, spc, nfft, options, work):
    out = os.path.join(work, "model_out.txt")
    result = subprocess.run([stepper, trace, out, str(spc), str(nfft), *options], capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"FAIL ctl replay: reference model stopped: {result.stderr.strip()}")
    model = []
    with open(out) as handle:
        for line in handle:
            values = [int(v) for v in line.split()]
            if len(values) != len(OUTPUTS) + 1:
                raise SystemExit(f"FAIL ctl replay: model line {len(model)} has {len(values)} fields")
            entry = dict(zip(OUTPUTS, values))
            entry["seq_flags"] = values[-1]
            model.append(entry)
    return model


def compare(rows, model):
    # At power-up the outputs are arbitrary until the second edge that samples rst_n low.
    settled = next(c for c, row in enumerate(rows) if not row[0]["rst_n"]) + 2
    differ = {}
    first = []
    # The snapshot buffer is not reset and its entries have no meaning until
    # DONE is set, so SNAP_DATA reads are compared only after firmware has
    # seen DONE in a SNAP_CTRL read since the last reset or capture start.
    done_seen = False
    for clock, ((ins, rtl, _, _), exp) in enumerate(zip(rows, model)):
        if not ins["rst_n"]:
            done_seen = False
        if exp["pready"] and ins["paddr"] == A_SNAP_CTRL:
            if ins["pwrite"] and ins["pwdata"] & 0x130:
                done_seen = False
            elif not ins["pwrite"] and not exp["pslverr"]:
                done_seen = bool(exp["prdata"] >> 18 & 1)
        if clock < settled:
            continue
        names = [name for name in OUTPUTS if name not in ("prdata", "pslverr")]
        if rtl["pready"] or exp["pready"]:
            names += ["pslverr"]
            if done_seen or ins["paddr"] != A_SNAP_DATA or ins["pwrite"] or exp["pslverr"]:
                names += ["prdata"]
        for name in names:
            if rtl[name] != exp[name]:
                differ[name] = differ.get(name, 0) + 1
                if len(first) < 10:
                    first.append(f"clock {clock}: {name} RTL {rtl[name]:#x} model {exp[name]:#x}")
    return differ, first


def coverage(rows, model, cdc, qam64, snap):
    """Stimulus coverage the issue list asks for; returns the items missed."""
    writable, readonly, absent = register_map(cdc, snap)
    missed = []
    flags = [{name: (ins["flags"] >> bit) & 1 for bit, name in enumerate(FLAG_BITS)} for ins, _, _, _ in rows]

    # completed transfers: completion clock, action clock, address, write, data, error, read data
    transfers = []
    for clock, (ins, _, _, _) in enumerate(rows):
        out = model[clock]
        if out["pready"]:
            transfers.append((clock, clock - 1, ins["paddr"], ins["pwrite"], ins["pwdata"], out["pslverr"],
                              out["prdata"]))

    def seen(what, ok):
        if not ok:
            missed.append(what)

    reads_ok = {a for _, _, a, w, _, e, _ in transfers if not w and not e}
    writes_ok = {a for _, _, a, w, _, e, _ in transfers if w and not e}
    read_err = {a for _, _, a, w, _, e, _ in transfers if not w and e}
    write_err = {a for _, _, a, w, _, e, _ in transfers if w and e}
    for a in sorted(writable | readonly):
        seen(f"read of {a:#05x}", a in reads_ok or (a == A_SNAP_DATA and snap and a in reads_ok))
    for a in sorted(writable):
        seen(f"write of {a:#05x}", a in writes_ok)
    for a in sorted(readonly):
        seen(f"PSLVERR on a write of read-only {a:#05x}", a in write_err)
    for a in sorted(absent):
        seen(f"PSLVERR on a read of built-out {a:#05x}", a in read_err)
        seen(f"PSLVERR on a write of built-out {a:#05x}", a in write_err)
    seen("PSLVERR on an unmapped address", any(a not in writable | readonly | absent and a & 3 == 0
                                               for a in read_err))
    seen("PSLVERR on an unaligned address", any(a & 3 for a in read_err | write_err))

    def write_error(address, test):
        return any(w and e and a == address and test(d) for _, _, a, w, d, e, _ in transfers)

    seen("PSLVERR on a reserved MODE", write_error(A_MODE, lambda d: d & 3 == 3))
    if not qam64:
        seen("PSLVERR on 64QAM in a build without it", write_error(A_MODE, lambda d: d & 3 == 2))
    if cdc:
        seen("PSLVERR on a reserved CD_MODE", write_error(A_CD_CTRL, lambda d: d & 3 == 3))
    seen("PSLVERR on a SKEW field out of range", write_error(A_SKEW, lambda d: True))
    seen("PSLVERR on ACQ_START with ACQ_STOP", write_error(A_ACQ, lambda d: d & 3 == 3))
    if snap:
        seen("PSLVERR on a reserved SNAP_CTRL source", write_error(A_SNAP_CTRL, lambda d: d & 3 == 3))
        seen("PSLVERR on a SNAP_CTRL write during a capture", write_error(A_SNAP_CTRL, lambda d: d & 3 != 3))
        seen("PSLVERR on a SNAP_DATA read during a capture", A_SNAP_DATA in read_err)

    # sequencer transitions, from the model's state
    moves = set()
    for clock in range(1, len(model)):
        a, b = model[clock - 1]["seq_state"], model[clock]["seq_state"]
        if a != b:
            moves.add((a, b))
    need = {(IDLE, SIGNAL), (SIGNAL, TIMING), (TIMING, EQ_CMA), (EQ_CMA, FO_COARSE), (FO_COARSE, EQ_RDE),
            (FO_COARSE, FRAME), (EQ_RDE, FRAME), (FRAME, EQ_DD), (EQ_DD, LOCKED), (EQ_DD, FRAME), (LOCKED, FRAME),
            (EQ_DD, EQ_RDE), (LOCKED, EQ_RDE)}
    states = [SIGNAL, TIMING, EQ_CMA, FO_COARSE, EQ_RDE, FRAME, EQ_DD, LOCKED]
    if cdc:
        need |= {(SIGNAL, CD_SCAN), (CD_SCAN, TIMING), (CD_SCAN, SIGNAL)}
        states.insert(1, CD_SCAN)
    for s in states:
        need.add((s, IDLE))
        if s != SIGNAL:
            need.add((s, SIGNAL))
        if s >= EQ_CMA:
            need.add((s, TIMING))
    for a, b in sorted(need - moves):
        missed.append(f"sequencer {NAMES[a]} to {NAMES[b]}")
    status_reads = [d for _, _, a, w, _, e, d in transfers if a == A_STATUS and not w and not e]
    causes = {(d >> 12) & 15 for d in status_reads}
    for c in range(len(CAUSES)):
        if c != 6 or cdc:
            seen(f"STATUS with cause {CAUSES[c]}", c in causes)

    # the cases where requests meet
    def inputs(clock):
        return rows[clock][0] if 0 <= clock < len(rows) else None

    def action_with(address, write, test):
        return any(a == address and w == write and not e and test(act, d) for _, act, a, w, d, e, _ in transfers)

    def pulse_at(clock, name):
        return 0 <= clock < len(flags) and flags[clock][name]

    seen("INT_STATUS clear at the edge of a slip event",
         action_with(A_INT_STATUS, 1, lambda act, d: pulse_at(act - 1, "slip_x") or pulse_at(act - 1, "slip_y")))
    seen("INT_STATUS clear at the edge of a LOS event",
         action_with(A_INT_STATUS, 1, lambda act, d: pulse_at(act - 1, "los") and not pulse_at(act - 2, "los")))
    seen("SLIP_CNT read at the edge of an increment",
         action_with(A_SLIP, 0, lambda act, d: pulse_at(act - 1, "slip_x") or pulse_at(act - 1, "slip_y")))
    seen("RESEED_CNT read at the edge of an increment",
         action_with(A_RESEED, 0, lambda act, d: pulse_at(act - 1, "reseed_event")))
    for k in range(4):
        seen(f"CLIP_CNT_{k} read at the edge of an FE increment",
             any(a == A_CLIP[k] and not w and not e and rows[c][0][f"clip{k}"] > 0 and c < len(rows)
                 for c, _, a, w, _, e, _ in transfers if c < len(rows)))
    seen("sticky error at the action edge of ACQ_START",
         action_with(A_ACQ, 1, lambda act, d: d & 1 and pulse_at(act - 1, "gb_overflow")))
    seen("STATUS read latching the monitors", A_STATUS in reads_ok)
    seen("MON_LATCH", action_with(A_ACQ, 1, lambda act, d: d & 8))
    for lag in (6, 7):
        seen(f"monitor latch {lag} clocks after mon_valid",
             action_with(A_ACQ, 1, lambda act, d: d & 8 and 0 <= act - lag and rows[act - lag][0]["mon_valid"]))
    seen("monitor latch at the edge of a new offset",
         action_with(A_ACQ, 1, lambda act, d: d & 8 and act >= 1
                     and inputs(act)["fo_est"] != inputs(act - 1)["fo_est"]))
    commits = [c for c, _, a, w, d, e, _ in transfers if a == A_ACQ and w and not e and d & 4]
    shadow_writes = {c for c, _, a, w, _, e, _ in transfers if a in SHADOWED + TIMEOUTS and w and not e}
    seen("COMMIT right after a shadow write", any(c - 3 in shadow_writes for c in commits))
    seen("shadow write right after COMMIT", any(c + 3 in shadow_writes for c in commits))

    # decision-quality rules, from the model's flags of each clock
    seq_flags = [out["seq_flags"] for out in model]
    state = [out["seq_state"] for out in model]

    def flagged(bit, where):
        return [c for c in range(len(model) - 1) if seq_flags[c] & bit and state[c] in where]

    quality = flagged(F_QUALITY, (EQ_DD, LOCKED))
    fired = [c for c in quality if state[c + 1] == EQ_RDE]
    for st in (FRAME, EQ_DD):
        held = flagged(F_HELD, (st,))
        seen(f"{NAMES[st]} advance held by the decision-quality measure", held)
        seen(f"{NAMES[st]} timeout while held by the measure",
             any(seq_flags[c] & F_TIMEOUT and state[c + 1] == SIGNAL for c in held))
        seen(f"{NAMES[st]} advance let pass by the measure",
             any(state[c + 1] == st + 1 for c in flagged(F_READY, (st,))))
    seen("decision-quality fall-back from EQ_DD", any(state[c] == EQ_DD for c in fired))
    seen("decision-quality fall-back from LOCKED", any(state[c] == LOCKED for c in fired))
    # a run that starts in LOCKED fires at the third clock of LOCKED at the earliest
    seen("decision-quality run carried from EQ_DD into LOCKED",
         any(state[c] == LOCKED and EQ_DD in (state[c - 1], state[c - 2]) for c in fired if c >= 2))
    seen("decision-quality fall-back at the clock of the EQ_DD advance",
         any(seq_flags[c] & F_READY and state[c] == EQ_DD for c in fired))
    seen("decision-quality fall-back at the clock of the EQ_DD timeout",
         any(seq_flags[c] & F_TIMEOUT for c in fired))
    for name, target in (("los", SIGNAL), ("gb_overflow", TIMING), ("tim_loss", TIMING), ("frm_loss", FRAME)):
        seen(f"decision-quality fall-back in the clock of {name}",
             any(flags[c - 1][name] and state[c + 1] == target for c in quality if c >= 1))
    seen("decision-quality fall-back at the action edge of ACQ_START",
         action_with(A_ACQ, 1, lambda act, d: d & 1 and act in quality))
    seen("decision-quality fall-back at the action edge of ACQ_STOP",
         action_with(A_ACQ, 1, lambda act, d: d & 2 and act in quality))
    seen("INT_STATUS clear at the edge of a decision-quality fall-back",
         action_with(A_INT_STATUS, 1, lambda act, d: d & 0x800 and act in fired))
    seen("DQ_CNT read at the edge of a decision-quality fall-back",
         action_with(A_DQ_CNT, 0, lambda act, d: act in fired))
    seen("INT_STATUS read with QUALITY set",
         any(a == A_INT_STATUS and not w and not e and d & 0x800 for _, _, a, w, _, e, d in transfers))
    seen("DQ_CNT read nonzero", any(a == A_DQ_CNT and not w and not e and d for _, _, a, w, _, e, d in transfers))
    for bit, name in ((24, "PA_X"), (25, "PA_Y")):
        seen(f"STATUS with {name} set", any(d >> bit & 1 for d in status_reads))
    pa_writes = [(act, d & 15) for _, act, a, w, d, e, _ in transfers if a == A_PA_LEN and w and not e]

    def pa_len_shadow(act):
        before = [d for c, d in pa_writes if c < act]
        return before[-1] if before else None

    seen("PA_LEN held through a COMMIT that would change it",
         action_with(A_ACQ, 1, lambda act, d: d & 4 and not d & 1 and act + 1 < len(model)
                     and pa_len_shadow(act) not in (None, model[act + 1]["cfg_pa_len"])))
    seen("PA_LEN taken at ACQ_START",
         any(model[c]["acq_restart"] and model[c]["cfg_pa_len"] != model[c - 1]["cfg_pa_len"]
             for c in range(1, len(model))))
    seen("CPR_CTRL through COMMIT", any(model[c]["cfg_wj_en"] for c in range(len(model))))

    # EQ_CTRL.TRACK_EN: its reset value read back, both values read, and both ways through COMMIT and ACQ_START
    eq_ctrl_reads = [(c, d) for c, _, a, w, _, e, d in transfers if a == A_EQ_CTRL and not w and not e]
    eq_ctrl_writes = [c for c, _, a, w, _, e, _ in transfers if a == A_EQ_CTRL and w and not e]
    resets = [c for c in range(len(rows)) if not rows[c][0]["rst_n"]]
    seen("EQ_CTRL read at its reset value with TRACK_EN set",
         any(d & 7 == 7 and any(r < c and not any(r < w < c for w in eq_ctrl_writes) for r in resets)
             for c, d in eq_ctrl_reads))
    for value in (0, 1):
        seen(f"EQ_CTRL read with TRACK_EN {value}", any(d >> 2 & 1 == value for _, d in eq_ctrl_reads))
    for name, test in (("COMMIT", lambda d: d & 4 and not d & 1), ("ACQ_START", lambda d: d & 1)):
        for before, after in ((1, 0), (0, 1)):
            seen(f"TRACK_EN from {before} to {after} through {name}",
                 action_with(A_ACQ, 1, lambda act, d: test(d) and act + 1 < len(model)
                             and model[act]["cfg_track_en"] == before and model[act + 1]["cfg_track_en"] == after
                             and model[act]["cfg_recentre_en"] == model[act + 1]["cfg_recentre_en"]))

    # accesses around the release of reset: the setup clock relative to the first clock with rst_n high
    releases = [c for c in range(1, len(rows)) if rows[c][0]["rst_n"] and not rows[c - 1][0]["rst_n"]]
    setups = [c for c in range(1, len(rows)) if rows[c][0]["psel"] and not rows[c][0]["penable"]]
    for offset in range(-2, 4):
        seen(f"setup clock {offset} clocks from the release of reset",
             any(s - r == offset for r in releases for s in setups if abs(s - r) < 8))
    seen("reset in mid-transfer", any(not rows[c][0]["rst_n"] and rows[c][0]["psel"] and rows[c][0]["penable"]
                                      for c in range(len(rows))))

    # snapshot: a capture from every tap point, read back after DONE, and a read at a capture's start edge
    if snap:
        ctrl_reads = [(c, d) for c, _, a, w, _, e, d in transfers if a == A_SNAP_CTRL and not w and not e]
        for src in range(3):
            seen(f"snapshot capture running from tap {src}", any(d & 3 == src and d >> 17 & 1 for _, d in ctrl_reads))
            seen(f"snapshot capture done from tap {src}", any(d & 3 == src and d >> 18 & 1 for _, d in ctrl_reads))
        seen("SNAP_DATA read after a capture", A_SNAP_DATA in reads_ok)
        seen("SNAP_DATA read at the edge at which an event starts a capture",
             action_with(A_SNAP_DATA, 0, lambda act, d: rows[act][2][0]))
        seen("snapshot entry read back nonzero",
             any(a == A_SNAP_DATA and not w and not e and d for _, _, a, w, _, e, d in transfers))

    # DGD
    dgd = {d for _, _, a, w, _, e, d in transfers if a == A_DGD and not w and not e}
    seen("five DGD_EST readings", len(dgd) >= 5)
    return missed, len(transfers), moves


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trace", required=True)
    parser.add_argument("--stepper", required=True)
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--nfft", type=int, required=True)
    parser.add_argument("--options", default="")
    args = parser.parse_args()
    options = args.options.split()
    rows = parse(args.trace)
    if not rows:
        print(f"FAIL ctl replay: empty trace {args.trace}")
        return 1
    model = step_model(args.stepper, args.trace, args.spc, args.nfft, options,
                       os.path.dirname(os.path.abspath(args.trace)))
    if len(model) != len(rows):
        print(f"FAIL ctl replay: the model gave {len(model)} clocks for {len(rows)}")
        return 1
    differ, first = compare(rows, model)
    missed, count, moves = coverage(rows, model, "nocdc" not in options, "noqam64" not in options,
                                    "nosnap" not in options)
    print(f"ctl replay {args.trace}: {len(rows)} clocks, {count} transfers, {len(moves)} state transitions, "
          f"differences {differ or 'none'}")
    for line in first:
        print("  " + line)
    for item in missed:
        print(f"  not covered: {item}")
    if differ or missed:
        print("FAIL ctl replay")
        return 1
    print("PASS ctl replay")
    return 0


if __name__ == "__main__":
    sys.exit(main())
