#!/usr/bin/env python3
"""Drive the MEQ/MUP testbench and check its results against the reference model."""
import argparse
import os
import subprocess
import sys

# one BLAS thread: the fits are small and a loaded host makes threads slower
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_stim as em  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

STATE_CMA = "cma"
STATE_RDE = "rde"
STATE_DD = "dd"

# loop latency in clocks from the unit chapters: MEQ multiplier to output 6,
# MUP from the MEQ output to the MEQ multiplier 12 (CMA, RDE) and 9 after the
# decision (DD)
MEQ_MULT_TO_OUT = 6
MUP_BLIND = 12
MUP_DD = 9
LOOP_BUDGET_64 = 32

# decision delay: FOE 2 clocks, CPR decisions and the CPR's look-ahead beats
FOE_LATENCY = 2
CPR_DECISION = {4: 10, 8: 11, 16: 11, 32: 12, 64: 12}
LOOKAHEAD = {4: 4, 8: 2, 16: 1, 32: 0, 64: 0}

# an output this far below the CMA phase's final SNR counts as unconverged,
# and the run must start there
CONV_START_DB = 6.0


def decision_delay(spc):
    return FOE_LATENCY + CPR_DECISION[spc] + LOOKAHEAD[spc]


def write_input(path, rx, spc, valid=None, suspect=None):
    nbeat = rx.shape[1] // (2 * spc)
    with open(path, "w") as handle:
        for b in range(nbeat):
            v = 1 if valid is None else int(valid[b])
            s = 0 if suspect is None else int(suspect[b])
            parts = [str(v), str(s)]
            for p in range(2):
                seg = rx[p, b * 2 * spc:(b + 1) * 2 * spc]
                for z in seg:
                    parts.append("%d %d" % (int(z.real), int(z.imag)))
            handle.write(" ".join(parts) + "\n")


def write_ctl(path, nclock, seed=None, track_off=None):
    """TRACK_EN and the CPR's gains a_X, a_Y for clocks 0 to nclock - 1, one line per clock. Without a seed
    both gains stay 1.0 (4096). With one they change every 256 clocks, mostly near 1.0 and sometimes at
    the ends of their range, so that the decision quality's multiply sees every magnitude. TRACK_EN is 1
    except in the clocks of track_off (first, last)."""
    rng = np.random.default_rng(seed) if seed is not None else None
    gains = [4096, 4096]
    with open(path, "w") as handle:
        for clock in range(nclock):
            if rng is not None and clock % 256 == 0:
                for p in range(2):
                    pick = rng.random()
                    gains[p] = (int(rng.integers(3400, 4900)) if pick < 0.7 else
                                int(rng.integers(1, 1024)) if pick < 0.8 else
                                int(rng.integers(12000, 16384)) if pick < 0.9 else 4096)
            track = 0 if track_off and track_off[0] <= clock < track_off[1] else 1
            handle.write("%d %d %d\n" % (track, gains[0], gains[1]))


def ctl_fields(row):
    """TRACK_EN, a_X and a_Y of a trace row, as the model takes them at the end of its line."""
    return "%d %d %d" % tuple(row[-3:])


def read_output(path, spc):
    clocks, beats, sus, data = [], [], [], []
    with open(path) as handle:
        for line in handle:
            f = [int(x) for x in line.split()]
            if len(f) != 3 + 4 * spc:
                raise RuntimeError("bad output line: " + line[:80])
            clocks.append(f[0])
            beats.append(f[1])
            sus.append(f[2])
            v = np.array(f[3:]).reshape(2 * spc, 2)
            data.append((v[:, 0] + 1j * v[:, 1]).reshape(2, spc))
    return np.array(clocks), np.array(beats), np.array(sus), data


def read_trace(path):
    with open(path) as handle:
        return [[int(x) for x in line.split()] for line in handle]


def slicer(v, mod):
    """The testbench's ideal slicer, which makes the decisions it feeds back."""
    grid = em.GRID[mod]
    levels = em.ORDER[mod]
    idx = max(0, min(levels - 1, int(np.floor(v / (2.0 * grid) + levels / 2.0))))
    return (2 * idx - (levels - 1)) * grid


def split_quality(f):
    """The model line without its trailing decision-quality fields, and those fields."""
    at = f.index("q")
    return f[:at], (int(f[at + 1]), int(f[at + 2]))


def check_loop(inp, out, trace, mod, spc, tag, work):
    """MEQ and MUP of the C++ model in closed loop over the traced clocks, fed with the testbench's
    pairs, states, restarts and decisions. Every output beat and eq_conv must match clock by clock."""
    grad = min(spc, 16)
    with open(inp) as handle:
        pair_lines = [line.split() for line in handle]
    clocks, beats, _, data = read_output(out, spc)
    # an output line's clock is 11 before the trace's
    rtl_out = {int(c) + 11: (int(b), d) for c, b, d in zip(clocks, beats, data)}
    first = next(index for index, row in enumerate(trace) if row[1])
    idle = " ".join(["0 0"] * (4 * spc))
    stored = {}
    lines = []
    for row in trace[first:]:
        cycle, _, restart, state, _, dec_valid, dec_beat = row[:7]
        k = cycle - 11
        valid, suspect, pairs = ((int(pair_lines[k][0]), int(pair_lines[k][1]), " ".join(pair_lines[k][2:]))
                                 if 0 <= k < len(pair_lines) else (0, 0, idle))
        decision = []
        y = stored.get(dec_beat) if dec_valid else None
        for p in range(2):
            for n in range(grad):
                d = (slicer(y[p, n].real, mod), slicer(y[p, n].imag, mod)) if y is not None else (0, 0)
                decision.append("%d %d 1024 0" % d)
        if cycle in rtl_out:
            stored[rtl_out[cycle][0]] = rtl_out[cycle][1]
        lines.append("%d %d %d %d %d 0 0 %s %s %s %d" % (valid, state, restart, dec_valid, dec_beat, pairs,
                                                        " ".join(decision), ctl_fields(row), suspect))
    rows = refmodel.run("mup", spc, mod, lines, [], os.path.join(work, tag))
    flag_bad, beat_bad, dq_bad = [], [], []
    for row, f in zip(trace[first:], rows):
        f, quality = split_quality(f)
        cycle, conv = row[0], row[7]
        if list(quality) != row[-5:-3]:
            dq_bad.append(cycle)
        if int(f[3]) != conv:
            flag_bad.append(cycle)
        model_valid = f[0] == "1"
        if model_valid or cycle in rtl_out:
            same = model_valid and cycle in rtl_out and int(f[1]) == rtl_out[cycle][0]
            if same:
                values = [int(v) for v in f[9:f.index("t")] if v != "t"] if "t" in f else [int(v) for v in f[9:]]
                sym = (np.array(values[0::2]) + 1j * np.array(values[1::2])).reshape(2, spc)
                same = np.array_equal(sym, rtl_out[cycle][1])
            if not same:
                beat_bad.append(cycle)
    first_at = lambda v: (" (first at clock %d)" % v[0]) if v else ""
    print("loop %s: %d clocks against the model, eq_conv differs in %d%s, output beats differ in %d%s, "
          "dq_valid and dq_level differ in %d%s" % (tag, len(rows), len(flag_bad), first_at(flag_bad),
                                                   len(beat_bad), first_at(beat_bad), len(dq_bad),
                                                   first_at(dq_bad)))
    return not flag_bad and not beat_bad and not dq_bad


def model_loop(args, inp, out, trace, mod, tag):
    """The reference model's MEQ and MUP in closed loop over the traced clocks, with the testbench's pairs,
    states, restarts, enables and decisions. Every output is compared clock by clock: output beats, window
    offsets, tap strobes with their taps and offset, eq_conv, tap_limit and reseed_event."""
    spc = args.spc
    grad = min(spc, 16)
    with open(inp) as handle:
        pair_lines = [line.split() for line in handle]
    clocks, beats, _, data = read_output(out, spc)
    rtl_out = {int(c) + 11: (int(b), d) for c, b, d in zip(clocks, beats, data)}
    first = next(index for index, row in enumerate(trace) if row[1])
    idle = " ".join(["0 0"] * (4 * spc))
    stored = {}
    lines = []
    for row in trace[first:]:
        cycle, _, restart, state, _, dec_valid, dec_beat = row[:7]
        recentre, reseed = row[12], row[13]
        k = cycle - 11
        valid, suspect, pairs = ((int(pair_lines[k][0]), int(pair_lines[k][1]), " ".join(pair_lines[k][2:]))
                                 if 0 <= k < len(pair_lines) else (0, 0, idle))
        decision = []
        y = stored.get(dec_beat) if dec_valid else None
        for p in range(2):
            for n in range(grad):
                d = (slicer(y[p, n].real, mod), slicer(y[p, n].imag, mod)) if y is not None else (0, 0)
                decision.append("%d %d 1024 0" % d)
        if cycle in rtl_out:
            stored[rtl_out[cycle][0]] = rtl_out[cycle][1]
        lines.append("%d %d %d %d %d %d %d %s %s %s %d" % (valid, state, restart, dec_valid, dec_beat, recentre,
                                                          reseed, pairs, " ".join(decision), ctl_fields(row), suspect))
    rows = refmodel.run("mup", spc, mod, lines, [], os.path.join(args.work, tag + "_model"))

    bad = {name: [] for name in ("beat", "win_offset", "strobe", "taps", "offset", "eq_conv", "tap_limit",
                                 "reseed_event", "dq")}
    levels = []
    for row, f in zip(trace[first:], rows):
        f, quality = split_quality(f)
        cycle = row[0]
        if list(quality) != row[-5:-3]:
            bad["dq"].append(cycle)
        if quality[0]:
            levels.append(quality[1])
        if int(f[3]) != row[7]:
            bad["eq_conv"].append(cycle)
        if int(f[5]) != row[10]:
            bad["tap_limit"].append(cycle)
        if int(f[6]) != row[11]:
            bad["reseed_event"].append(cycle)
        if int(f[2]) != row[8]:
            bad["strobe"].append(cycle)
        elif row[8]:
            if int(f[7]) != row[9]:
                bad["offset"].append(cycle)
            if [int(float(v)) for v in f[f.index("t") + 1:]] != row[15:15 + 120]:
                bad["taps"].append(cycle)
        model_valid = f[0] == "1"
        if model_valid or cycle in rtl_out:
            same = model_valid and cycle in rtl_out and int(f[1]) == rtl_out[cycle][0]
            if same:
                end = f.index("t") if "t" in f else len(f)
                values = [int(float(v)) for v in f[9:end]]
                sym = (np.array(values[0::2]) + 1j * np.array(values[1::2])).reshape(2, spc)
                same = np.array_equal(sym, rtl_out[cycle][1])
                if int(f[8]) != row[14]:
                    bad["win_offset"].append(cycle)
            if not same:
                bad["beat"].append(cycle)
    compared = sum(1 for f in rows if f[0] == "1")
    tracked = sum(1 for row in trace[first:] if row[3] in (8, 9) and row[-3])
    untracked = sum(1 for row in trace[first:] if row[3] in (8, 9) and not row[-3])
    strobes = sum(1 for f in rows if f[2] == "1")
    differ = ", ".join("%s %d%s" % (name, len(v), (" (first at clock %d)" % v[0]) if v else "")
                       for name, v in bad.items())
    print("model %s: %d clocks, %d output beats, %d tap sets compared, DD with TRACK_EN 1 in %d clocks and 0 in %d; "
          "differ: %s" % (tag, len(rows), compared, strobes, tracked, untracked, differ))
    if levels:
        print("model %s: dq_level valid in %d clocks, last %d, range %d to %d" % (
            tag, len(levels), levels[-1], min(levels), max(levels)))
    return not any(bad.values()), bad


def tap_measures(parts):
    """The mup chapter's measures of one tap set (120 parts from the trace, filter*15 + tap, I then Q),
    written again here from the chapter: row moments of the taps shifted right by 4, the same moments of
    filter 1 alone, and the singularity test on the band-centre sums."""
    taps = np.array(parts, dtype=np.int64).reshape(4, 15, 2)
    energy = np.sum((taps >> 4) ** 2, axis=2)
    rows = np.array([energy[0] + energy[1], energy[2] + energy[3]])
    m0 = rows.sum(axis=1)
    m1 = (rows * (np.arange(15) - 7)).sum(axis=1)
    cross_m0 = int(energy[1].sum())
    cross_m1 = int((energy[1] * (np.arange(15) - 7)).sum())
    h = [(int(a) >> 4, int(b) >> 4) for a, b in taps.sum(axis=1)]
    mul = lambda u, v: (u[0] * v[0] - u[1] * v[1], u[0] * v[1] + u[1] * v[0])
    first, second = mul(h[0], h[3]), mul(h[1], h[2])
    sat = lambda v: max(-32768, min(32767, v >> 2))
    det_i, det_q = sat(first[0] - second[0]), sat(first[1] - second[1])
    norm = [min(65535, (h[0][0] ** 2 + h[0][1] ** 2 + h[1][0] ** 2 + h[1][1] ** 2) >> 2),
            min(65535, (h[2][0] ** 2 + h[2][1] ** 2 + h[3][0] ** 2 + h[3][1] ** 2) >> 2)]
    return {"m0": [int(v) for v in m0], "m1": [int(v) for v in m1], "cross_m0": cross_m0, "cross_m1": cross_m1,
            "pair_m0": int(m0.sum()),
            "pair_m1": int(m1.sum()), "singular": det_i ** 2 + det_q ** 2 < (norm[0] * norm[1]) >> 4}


def check_reseed_rule(trace, event_clock):
    """The re-seed that reseed_event reports in clock e was loaded at the end of L = e - 1 from the result
    of the set on the port in L - 16. That set must be singular, and the set on the port in L + 2 must hold
    the X row unchanged and the Y row reversed from it about R, with the negations as the chapter gives
    them (the ones' complement of a master part rounds to minus the tap, or one less). R is the point of
    filter 1's moments, kept within one of the X row's point."""
    at = {row[0]: row for row in trace}
    # the bus only changes with a strobe, so the set on the port in clock e is the latest strobe up to e
    before = next((row for row in reversed(trace) if row[0] <= event_clock and row[8]), None)
    source, after = at.get(event_clock - 17), at.get(event_clock + 1)
    if not (source and before and after and source[8] and after[8]):
        return False, "tap sets missing around the re-seed"
    meas = tap_measures(source[15:135])

    def centroid_point(m0, m1):
        q = min(14, (4 * abs(m1) + m0) // (2 * m0)) if m0 else 0
        return 14 - q if m1 < 0 else 14 + q

    row = centroid_point(meas["m0"][0], meas["m1"][0])
    point = max(row - 1, min(row + 1, centroid_point(meas["cross_m0"], meas["cross_m1"])))
    old = np.array(before[15:135]).reshape(4, 15, 2)
    new = np.array(after[15:135]).reshape(4, 15, 2)
    worst = 0
    for k in range(15):
        j = point - k
        xy = old[1, j] if 0 <= j < 15 else np.zeros(2, int)
        xx = old[0, j] if 0 <= j < 15 else np.zeros(2, int)
        want = [(-xy[0], xy[1]), (xx[0], -xx[1])] if 0 <= j < 15 else [(0, 0), (0, 0)]
        for f, (wi, wq) in zip((2, 3), want):
            worst = max(worst, abs(new[f, k, 0] - wi), abs(new[f, k, 1] - wq))
    ok = meas["singular"] and np.array_equal(new[:2], old[:2]) and worst <= 1
    return ok, "set of clock %d singular %s, R %d (X row %d), X row kept %s, Y row within %d LSB of the reversal" % (
        event_clock - 17, meas["singular"], point, row, np.array_equal(new[:2], old[:2]), worst)


def best_fits(y, sym, first_out, count, spc):
    """For each output polarization over output beats first_out.., the sent polarization and delay that fit
    best with a complex gain, as (SNR of that fit, polarization, delay, gain)."""
    hb = -(-23 // (2 * spc))
    res = []
    for p in range(2):
        best = None
        yp = y[p, first_out * spc:(first_out + count) * spc]
        for q in range(2):
            for delay_sym in range(-8, 9):
                first = first_out * spc + hb * spc - 6 - delay_sym
                if first < 0 or first + len(yp) > sym.shape[1]:
                    continue
                ref = sym[q, first:first + len(yp)]
                gain = np.vdot(ref, yp) / np.vdot(ref, ref)
                err = np.mean(np.abs(yp - gain * ref) ** 2)
                snr = 10 * np.log10(np.abs(gain) ** 2 * np.mean(np.abs(ref) ** 2) / err)
                if best is None or snr > best[0]:
                    best = (snr, q, delay_sym, gain)
        res.append(best)
    return res


def polarization_fit(y, sym, first_out, count, spc):
    """The best fit of each output polarization as (SNR, sent polarization, delay)."""
    return [None if fit is None else fit[:3] for fit in best_fits(y, sym, first_out, count, spc)]


def window_snr(y, sym, first_out, count, spc):
    """SNR of the output beats first_out.. against the sent symbols, with a
    complex gain fitted per polarization, best input polarization and delay."""
    hb = -(-23 // (2 * spc))
    res = []
    for p in range(2):
        best = None
        yp = y[p, first_out * spc:(first_out + count) * spc]
        for q in range(2):
            for delay_sym in range(-8, 9):
                first = first_out * spc + hb * spc - 6 - delay_sym
                if first < 0:
                    continue
                ref = sym[q, first:first + len(yp)]
                gain = np.vdot(ref, yp) / np.vdot(ref, ref)
                err = np.mean(np.abs(yp - gain * ref) ** 2)
                snr = 10 * np.log10(np.abs(gain) ** 2 * np.mean(np.abs(ref) ** 2) / err)
                if best is None or snr > best:
                    best = snr
        res.append(best)
    return min(res)


def coverage_file(name):
    """The run's coverage file when the Makefile builds with coverage."""
    if not os.environ.get("COV_VFLAGS"):
        return []
    return [f"+verilator+coverage+file+{os.environ['COV_DIR']}/{name}.dat"]


def run_tb(binary, work, tag, plus):
    out = os.path.join(work, tag + ".out")
    cmd = [binary, "+out=" + out] + plus
    cmd += coverage_file(os.path.relpath(work).replace(os.sep, "_") + "_" + tag)
    res = subprocess.run(cmd, capture_output=True, text=True, timeout=1800)
    log = os.path.join(work, tag + ".log")
    with open(log, "w") as handle:
        handle.write(res.stdout + res.stderr)
    if res.returncode != 0 or "tb_eq:" not in res.stdout:
        print(res.stdout[-2000:], res.stderr[-2000:])
        raise RuntimeError("testbench failed: " + tag)
    return out, res.stdout


def check_exact(args):
    """Fixed random taps and offsets, idle beats and suspect bits: every
    output beat must match the C++ model bit for bit and clock for clock."""
    spc = args.spc
    hbeats = -(-23 // (2 * spc))
    ok = True
    for case, offset in enumerate([0, 2, -2, 1, 0]):
        restart = 60 if case == 4 else -1
        rng = np.random.default_rng(args.seed * 100 + case)
        nbeat = 120
        rx = rng.integers(-512, 512, size=(2, 2 * spc * nbeat)) + 1j * rng.integers(-512, 512, size=(2, 2 * spc * nbeat))
        taps = rng.integers(-2048, 2048, size=(4, 15)) + 1j * rng.integers(-2048, 2048, size=(4, 15))
        if case % 2 == 0:
            taps = np.round(taps / 64)
        valid = rng.random(nbeat) > 0.25
        valid[:4] = True
        suspect = rng.random(nbeat) > 0.9
        inp = os.path.join(args.work, "exact%d.in" % case)
        tapfile = os.path.join(args.work, "exact%d.taps" % case)
        write_input(inp, rx, spc, valid, suspect)
        with open(tapfile, "w") as handle:
            handle.write("%d\n" % offset)
            for f in range(4):
                for k in range(15):
                    handle.write("%d %d\n" % (int(taps[f, k].real), int(taps[f, k].imag)))
        out, _ = run_tb(args.bin, args.work, "exact%d" % case,
                        ["+in=" + inp, "+taps=" + tapfile, "+cma=1000000", "+maxcycles=5000",
                         "+restart=%d" % restart])
        clocks, beats, sus, data = read_output(out, spc)

        # the C++ model clock by clock over the same lines, taps loaded before the first beat
        tap_text = " ".join("%d %d" % (int(taps[f, k].real), int(taps[f, k].imag)) for f in range(4) for k in range(15))
        lines = []
        for b in range(nbeat + 20):
            parts = []
            for p in range(2):
                seg = rx[p, b * 2 * spc:(b + 1) * 2 * spc] if b < nbeat else np.zeros(2 * spc)
                parts += ["%d %d" % (int(z.real), int(z.imag)) for z in seg]
            v = int(valid[b]) if b < nbeat else 0
            u = int(suspect[b]) if b < nbeat else 0
            lines.append("%d %d %d 1 %d %s %s" % (int(b == restart), v, u, offset, tap_text, " ".join(parts)))
        rows = refmodel.run("meq", spc, 0, lines, ["restart"], args.work)
        expect = []
        for clock, f in enumerate(rows):
            if f[0] == "1":
                values = [int(x) for x in f[3:f.index("w")]]
                sym = np.array(values[0::2]) + 1j * np.array(values[1::2])
                expect.append((clock, int(f[2]), int(f[1]), sym.reshape(2, spc)))
        mism = 0
        if len(data) != len(expect):
            print("exact %d: %d output beats, the model gives %d" % (case, len(data), len(expect)))
            ok = False
            continue
        for i, (clock, bnum, susp, sym) in enumerate(expect):
            if not np.array_equal(data[i], sym) or beats[i] != bnum or sus[i] != susp or clocks[i] != clock:
                mism += 1
        vidx = np.nonzero(valid)[0]
        lat = sorted(set(int(c) - int(v) for c, v in zip(clocks, vidx[hbeats:]))) if restart < 0 else "not taken"
        print("exact offset %+d%s: %d beats, %d mismatches with the model, latency %s" % (
            offset, " after restart" if restart >= 0 else "", len(expect), mism, lat))
        ok = ok and mism == 0 and (restart >= 0 or lat == [MEQ_MULT_TO_OUT + 1])
    return ok


def check_conv(args):
    """Convergence under DGD and a rotating SOP for each modulation. The SNR
    after convergence must reach the least-squares 15-tap bound for the same
    received samples minus a fixed allowance."""
    spc = args.spc
    ok = True
    plan = [
        # modulation, SNR in dB, CMA beats, RDE beats, DD beats, allowance in dB
        ("qpsk", 14.0, 800, 0, 3200, 1.0),
        ("16qam", 20.0, 800, 800, 3200, 1.5),
        ("64qam", 26.0, 800, 800, 3200, 2.0),
    ]
    delay = decision_delay(spc)
    for name, snr, ncma, nrde, ndd, allow in plan:
        if args.conv_mods and name not in args.conv_mods.split(","):
            continue
        mod = em.NAMES[name]
        nbeat = ncma + nrde + ndd + 8
        sym, rx = em.channel(mod, nbeat * spc, snr, 0.7, 1e-5, args.seed + mod)
        inp = os.path.join(args.work, "conv_%s.in" % name)
        write_input(inp, rx, spc)
        trace_path = os.path.join(args.work, "conv_%s.trace" % name)
        ctl = os.path.join(args.work, "conv_%s.ctl" % name)
        write_ctl(ctl, nbeat + 1200, seed=args.seed + 30 + mod)
        out, text = run_tb(args.bin, args.work, "conv_" + name,
                           ["+in=" + inp, "+mod=%d" % mod, "+cma=%d" % ncma, "+rde=%d" % nrde,
                            "+dddelay=%d" % delay, "+maxcycles=%d" % (nbeat + 1000),
                            "+trace=" + trace_path, "+ctl=" + ctl])
        clocks, beats, sus, data = read_output(out, spc)
        y = np.concatenate(data, axis=1)

        # flag against its model, then against the equalizer's real state
        trace = read_trace(trace_path)
        flag_ok = check_loop(inp, out, trace, mod, spc, name, args.work)
        conv_at = {row[0]: row[7] for row in trace}
        flag = np.array([conv_at.get(int(c) + 11, 0) for c in clocks])
        phases = [("cma", 0, ncma)]
        if nrde:
            phases.append(("rde", ncma, ncma + nrde))
        phases.append(("dd", ncma + nrde, len(flag)))
        early = window_snr(y, sym, 0, 32, spc)
        for phase, lo, hi in phases:
            # the flag of a beat's update shows 11 clocks after the beat
            seg = flag[lo + 11:hi]
            rise = int(np.argmax(seg)) + lo + 11 if seg.any() else None
            end_high = bool(seg[-1]) if len(seg) else False
            line = "flag %s %s: " % (name, phase)
            if phase == "cma":
                # the flag after beat j (11 clocks later) must be low while the
                # 32 beats up to j are still unconverged
                final = window_snr(y, sym, hi - 200, 200, spc)
                low_ok = True
                last_unconv = None
                for j in range(lo + 32, hi, 4):
                    if window_snr(y, sym, j - 32, 32, spc) < final - CONV_START_DB:
                        last_unconv = j
                        low_ok = low_ok and not flag[j + 11]
                at = window_snr(y, sym, max(0, rise - 11 - 64), 64, spc) if rise is not None else None
                phase_ok = end_high and rise is not None and low_ok and early <= final - CONV_START_DB
                line += "SNR %.2f dB over beats 0-31, %.2f dB over the last 200, last unconverged " \
                        "window ends at beat %s, flag low there %d, first set at beat %s (SNR %s dB " \
                        "over the 64 beats before it), set at the end %d: %s" % (
                            early, final, last_unconv, low_ok, rise, "%.2f" % at if at is not None else "-",
                            end_high, "ok" if phase_ok else "FAIL")
                flag_ok = flag_ok and phase_ok
            else:
                line += "first set at beat %s, set at the end %d (not checked)" % (rise, end_high)
            print(line)
        # output symbol i of the stream is input symbol i + first beat * P - 6
        hb = -(-23 // (2 * spc))
        skip = (ncma + nrde + ndd // 2) * spc
        count = len(y[0]) - skip
        meas = []
        for p in range(2):
            best = None
            for q in range(2):
                for delay_sym in range(-8, 9):
                    first = skip + hb * spc - 6 - delay_sym
                    ref = sym[q, first:first + count]
                    yp = y[p, skip:skip + len(ref)]
                    for quad in range(4):
                        r = ref * (1j ** quad)
                        err = np.mean(np.abs(yp - r) ** 2)
                        if best is None or err < best[0]:
                            best = (err, q, delay_sym, quad, np.mean(np.abs(r) ** 2))
            err, q, delay_sym, quad, pwr = best
            meas.append((10 * np.log10(pwr / err), q, delay_sym))
        bound = em.wiener_snr(rx, sym, mod, skip + hb * spc, count, 6)
        bound_db = min(b[0] for b in bound)
        summary = [x for x in text.splitlines() if x.startswith("tb_eq:")][0]
        conv_end = int(summary.split("eq_conv at end")[1].split(",")[0])
        this_ok = (all(m[0] >= bound_db - allow for m in meas) and meas[0][1] != meas[1][1] and conv_end == 1
                   and flag_ok)
        print("conv %-5s input SNR %.1f dB, LS bound %.2f dB, output %.2f / %.2f dB (pol %d/%d), "
              "allowance %.1f dB: %s  [%s]" % (name, snr, bound_db, meas[0][0], meas[1][0], meas[0][1],
                                                 meas[1][1], allow, "ok" if this_ok else "FAIL",
                                                 summary))
        ok = ok and this_ok
    return ok


def check_snr(args):
    """eq_conv at the SNR of the BER target and 1 dB below, and on outputs that stay mixed (two streams on each
    input polarization, 10 dB above the target), against the model clock by clock. 16QAM and 64QAM must raise
    the flag in EQ_CMA, the mixed outputs never. QPSK is only compared, because its flag does not rise at these
    SNRs yet (model_conv_qpsk)."""
    import check_conv as cc
    spc = args.spc
    ok = True
    nbeat = 1200
    cases = [(name, "conv", delta) for name in ("qpsk", "16qam", "64qam") for delta in (0.0, -1.0)]
    cases += [(name, "mixed", 10.0) for name in ("qpsk", "16qam", "64qam")]
    for name, kind, delta in cases:
        mod = em.NAMES[name]
        snr = cc.TARGET_DB[mod] + delta
        seed = args.seed + 31 * mod + int(delta)
        if kind == "conv":
            sym, rx = em.channel(mod, nbeat * spc, snr, 0.7, 1e-5, seed)
        else:
            sym, rx = cc.four_streams(mod, nbeat * spc, snr, seed)
        tag = "snr_%s_%s_%d" % (name, kind, int(round(snr * 100)))
        inp = os.path.join(args.work, tag + ".in")
        write_input(inp, rx, spc)
        trace_path = os.path.join(args.work, tag + ".trace")
        run_tb(args.bin, args.work, tag, ["+in=" + inp, "+mod=%d" % mod, "+cma=1000000",
                                          "+dddelay=%d" % decision_delay(spc), "+maxcycles=%d" % (nbeat + 1000),
                                          "+trace=" + trace_path])
        trace = read_trace(trace_path)
        same = check_loop(inp, os.path.join(args.work, tag + ".out"), trace, mod, spc, tag, args.work)
        first = next((row[0] for row in trace if row[7]), None)
        if kind == "mixed":
            want = first is None
        else:
            want = first is not None or mod == em.NAMES["qpsk"]
        this_ok = same and want
        print("snr %-5s %-5s %.2f dB: eq_conv first at clock %s in %d clocks, equal to the model %s: %s" % (
            name, kind, snr, first, len(trace), same, "ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def check_fallback(args):
    """CMA converges, then FO_COARSE for 20 beats, TIMING for 40 beats and
    EQ_CMA again. The flag must drop within three clocks of each state change
    and follow the model clock by clock, so a re-entered EQ_CMA sees no stale
    flag."""
    spc = args.spc
    mod = 0
    nbeat = 1100
    sym, rx = em.channel(mod, nbeat * spc, 14.0, 0.7, 1e-5, args.seed + 11)
    inp = os.path.join(args.work, "fallback.in")
    write_input(inp, rx, spc)
    trace_path = os.path.join(args.work, "fallback.trace")
    ctl = os.path.join(args.work, "fallback.ctl")
    write_ctl(ctl, nbeat + 1200, seed=args.seed + 40)
    out, _ = run_tb(args.bin, args.work, "fallback",
                    ["+in=" + inp, "+mod=0", "+cma=1000000", "+fallback=700",
                     "+maxcycles=%d" % (nbeat + 1000), "+trace=" + trace_path, "+ctl=" + ctl])
    trace = read_trace(trace_path)
    ok = check_loop(inp, out, trace, mod, spc, "fallback", args.work)
    changes = [i for i in range(1, len(trace)) if trace[i][3] != trace[i - 1][3] and trace[i][1]]
    late = [trace[i][0] for i in changes if i + 3 < len(trace) and trace[i + 3][7]]
    was_set = [trace[i][0] for i in changes if trace[i - 1][7]]
    states = [trace[i][3] for i in changes]
    this_ok = ok and not late and len(changes) == 4 and len(was_set) >= 1
    print("fallback: state changes at clocks %s to states %s, flag set before %d of them, "
          "still set 3 clocks after %d: %s" % ([trace[i][0] for i in changes], states, len(was_set),
                                                len(late), "ok" if this_ok else "FAIL"))
    return this_ok


def check_restart(args):
    """A second restart soon after the first, as in the sequencer test when ACQ_START follows a timeout's
    fall-back to SIGNAL within a few clocks. CMA runs with beats in flight, SIGNAL is entered in clock 400 and
    held for 30 clocks, and acq_restart comes k clocks after that entry (k < 0 before it). Every restart
    strobes the start taps in the next clock, and no other strobe comes within 9 clocks of the last restart,
    because the pipelines hold nothing from before it. Every output equals the model, and the bound checker
    of the MUP runs throughout."""
    spc = args.spc
    mod = 0
    nbeat = 900
    sym, rx = em.channel(mod, nbeat * spc, 14.0, 0.7, 1e-5, args.seed + 13)
    inp = os.path.join(args.work, "restart.in")
    write_input(inp, rx, spc)
    entry = 400
    ok = True
    for k in (-3, 0, 1, 5, 8):
        tag = "restart%+d" % k
        trace_path = os.path.join(args.work, tag + ".trace")
        try:
            out, _ = run_tb(args.bin, args.work, tag,
                            ["+in=" + inp, "+mod=0", "+cma=1000000", "+signal=%d" % entry, "+signal_len=30",
                             "+restart=%d" % (entry + k - 10), "+maxcycles=%d" % (nbeat + 1000),
                             "+trace=" + trace_path])
        except RuntimeError as error:
            print("%s: %s: FAIL" % (tag, error))
            ok = False
            continue
        trace = read_trace(trace_path)
        same, _ = model_loop(args, inp, out, trace, mod, tag)
        restarts = [trace[i][0] for i in range(1, len(trace))
                    if trace[i][2] or (trace[i][3] == 1 and trace[i - 1][3] != 1)]
        if not restarts:
            print("%s: no restart in the trace: FAIL" % tag)
            ok = False
            continue
        near = [row[0] for row in trace if restarts[0] < row[0] <= restarts[-1] + 9 and row[8]]
        want = sorted(set(r + 1 for r in restarts))
        this_ok = same and len(restarts) == (1 if k == 0 else 2) and near == want
        print("%s: restarts in clocks %s, strobes up to 9 clocks after the last %s, expected %s: %s" % (
            tag, restarts, near, want, "ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def check_pairing(args):
    """DD decisions at the edge of the 32-entry beat store. With one beat per
    clock a decision 32 clocks after its MEQ output is still paired, and one
    33 clocks after is dropped and counted, except for the last 32 beats,
    which no later beat overwrites."""
    spc = args.spc
    ok = True
    rng = np.random.default_rng(args.seed + 7)
    nbeat = 100
    rx = (rng.integers(-1, 1, size=(2, 2 * spc * nbeat)) * 2 + 1) * 64.0
    rx = rx + 1j * (rng.integers(-1, 1, size=(2, 2 * spc * nbeat)) * 2 + 1) * 64
    inp = os.path.join(args.work, "pairing.in")
    write_input(inp, rx, spc)
    for delay, expect_all in ((32, False), (33, True)):
        _, text = run_tb(args.bin, args.work, "pairing%d" % delay,
                         ["+in=" + inp, "+mod=0", "+cma=0", "+rde=0", "+dddelay=%d" % delay,
                          "+maxcycles=2000"])
        summary = [x for x in text.splitlines() if x.startswith("tb_eq:")][0]
        beats = int(summary.split()[1])
        drops = int(summary.split("drops")[1])
        expect = beats - 32 if expect_all else 0
        this_ok = drops == expect and beats > 0
        print("pairing decision delay %d: %d beats, %d decisions dropped, expected %d: %s" % (
            delay, beats, drops, expect, "ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def measure_latency(args, mode):
    """Probe beats hold a constellation point on every sample, so that the
    start taps, whose sum is a gain of two, give that point times two and the
    error is close to zero. An impulse covers exactly the centre samples of the
    gradient lanes of beat `start`, so that beat is the first with a large
    gradient. The first later probe whose output moves shows the loop latency
    in clocks, because one beat is presented per clock."""
    spc = args.spc
    grad = min(spc, 16)
    nbeat = 70
    start = 30
    rx = np.zeros((2, 2 * spc * nbeat), complex)
    # The RDE probe is the 64QAM point 7+3j (output 196+84j): it lies on a ring whose radius equals
    # the CMA radius, so the ring term, the CMA quarter and the gain term from its decisions are zero.
    rx[:, :] = 98 + 42j if mode == STATE_RDE else 64 + 64j
    first = 2 * spc * start - 12
    rx[:, first:first + 2 * grad] = 200 + 150j
    inp = os.path.join(args.work, "lat_%s.in" % mode)
    write_input(inp, rx, spc)
    delay = decision_delay(spc)
    plus = ["+in=" + inp, "+dddelay=%d" % delay, "+maxcycles=2000"]
    plus += {STATE_CMA: ["+mod=0", "+cma=1000000"],
             STATE_RDE: ["+mod=2", "+cma=0", "+rde=1000000"],
             STATE_DD: ["+mod=0", "+cma=0", "+rde=0"]}[mode]
    out, _ = run_tb(args.bin, args.work, "lat_" + mode, plus)
    clocks, beats, sus, data = read_output(out, spc)
    hb = -(-23 // (2 * spc))
    # output i comes from input beat i + hb, presented at clock i + hb; skip
    # the beats whose windows hold impulse samples
    ref = data[start - 3 - hb]
    clean = start + (2 * grad + 6) // (2 * spc) + 2
    for i in range(clean - hb, len(data)):
        if np.max(np.abs(data[i] - ref)) > 8:
            return (i + hb) - start, delay
    return None, delay


def check_latency(args):
    ok = True
    for mode in (STATE_CMA, STATE_RDE, STATE_DD):
        meas, delay = measure_latency(args, mode)
        expect = MEQ_MULT_TO_OUT + (delay + MUP_DD if mode == STATE_DD else MUP_BLIND)
        this_ok = meas == expect
        if args.spc == 64:
            this_ok = this_ok and meas is not None and meas <= LOOP_BUDGET_64
        print("latency SPC=%d %s loop: measured %s clocks, chapter %d (decision delay %d)%s: %s" % (
            args.spc, mode, meas, expect, delay,
            ", budget %d" % LOOP_BUDGET_64 if args.spc == 64 else "", "ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def gain_fit(y, sym, first_out, count, spc):
    """Magnitude of the least-squares gain and the SNR of each output polarization over output beats
    first_out.., on the sent polarization and delay that fit best."""
    return [None if fit is None else (float(np.abs(fit[3])), fit[0])
            for fit in best_fits(y, sym, first_out, count, spc)]


# suspect stretches in input beats: first beat, beats of dropout or burst, input gain in them, suspect beats
# after them with the gain the FE's AGC would leave there
SUSPECT_EVENTS = [
    ("CMA dropout", 300, 6, 0.03, 40, 1.6),
    ("RDE dropout", 1000, 6, 0.03, 40, 1.6),
    ("DD clipping burst", 1700, 10, 4.0, 60, 0.8),
    ("DD dropout", 2300, 6, 0.03, 40, 1.6),
]
# output gain after a DD stretch against the gain before it, and the SNR allowed to be lost
SUSPECT_GAIN_ROOM = 0.02
SUSPECT_SNR_ROOM = 1.0


def check_suspect(args):
    """Dropouts and a clipping burst with the suspect bit set over them and over a stretch of wrong input
    gain after them, in CMA, RDE and DD with TRACK_EN set. Every output equals the model clock by clock.
    Over each suspect stretch no tap set and no new dq_level may follow from its beats, and after a DD
    stretch the output's gain and SNR must be those of before it."""
    spc = args.spc
    mod, snr = 1, 20.0
    ncma, nrde, ndd = 800, 800, 1800
    nbeat = ncma + nrde + ndd
    sym, rx = em.channel(mod, nbeat * spc, snr, 0.7, 1e-5, args.seed + 60)
    suspect = np.zeros(nbeat, dtype=bool)
    for _, first, beats, gain, hold, after in SUSPECT_EVENTS:
        for lo, hi, g in ((first, first + beats, gain), (first + beats, first + beats + hold, after)):
            seg = rx[:, lo * 2 * spc:hi * 2 * spc] * g
            rx[:, lo * 2 * spc:hi * 2 * spc] = (np.clip(np.round(seg.real), -512, 511) +
                                                1j * np.clip(np.round(seg.imag), -512, 511))
        suspect[first:first + beats + hold] = True
    inp = os.path.join(args.work, "suspect.in")
    write_input(inp, rx, spc, suspect=suspect)
    trace_path = os.path.join(args.work, "suspect.trace")
    ctl = os.path.join(args.work, "suspect.ctl")
    write_ctl(ctl, nbeat + 1200, seed=args.seed + 61)
    delay = decision_delay(spc)
    out, _ = run_tb(args.bin, args.work, "suspect",
                    ["+in=" + inp, "+mod=%d" % mod, "+cma=%d" % ncma, "+rde=%d" % nrde, "+dddelay=%d" % delay,
                     "+maxcycles=%d" % (nbeat + 1000), "+trace=" + trace_path, "+ctl=" + ctl])
    trace = read_trace(trace_path)
    ok, _ = model_loop(args, inp, out, trace, mod, "suspect")
    clocks, _, sus, data = read_output(out, spc)
    y = np.concatenate(data, axis=1)
    strobe = {row[0]: row[8] for row in trace}
    level = {row[0]: (row[-5], row[-4]) for row in trace}

    # suspect output beats in runs, in the trace's clocks
    runs = []
    for i in np.flatnonzero(sus):
        if runs and i == runs[-1][1] + 1:
            runs[-1][1] = i
        else:
            runs.append([i, i])
    if len(runs) != len(SUSPECT_EVENTS):
        print("suspect: %d runs of suspect output beats for %d stretches: FAIL" % (len(runs), len(SUSPECT_EVENTS)))
        return False
    for (name, *_), (lo, hi) in zip(SUSPECT_EVENTS, runs):
        first, last = int(clocks[lo]) + 11, int(clocks[hi]) + 11
        dd = "DD" in name
        # an update reaches the port 11 clocks after a blind beat and 8 after a decision
        latency = delay + 8 if dd else 11
        quiet = [c for c in range(first + latency + 2, last + latency) if strobe.get(c)]
        levels = {level[c] for c in range(first + delay + 14, last + delay + 12) if c in level}
        held = len(levels) == 1
        this_ok = not quiet and held
        line = "suspect %s: output beats %d to %d, tap strobes inside %d, dq_level %s" % (
            name, lo, hi, len(quiet), "held" if held else "moved")
        if dd:
            before = gain_fit(y, sym, lo - 200, 200, spc)
            after = gain_fit(y, sym, hi + 100, 200, spc)
            for p in range(2):
                this_ok = (this_ok and abs(after[p][0] / before[p][0] - 1) <= SUSPECT_GAIN_ROOM
                           and after[p][1] >= before[p][1] - SUSPECT_SNR_ROOM)
            line += "; gain %.4f / %.4f before, %.4f / %.4f after (%.0f %% allowed), SNR %.2f / %.2f dB before, " \
                    "%.2f / %.2f dB after" % (before[0][0], before[1][0], after[0][0], after[1][0],
                                              100 * SUSPECT_GAIN_ROOM, before[0][1], before[1][1], after[0][1],
                                              after[1][1])
        print(line + ": " + ("ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def check_pdl(args, cases=((3.0, 0.0), (6.0, 0.0)), stop=False):
    """45-degree polarization state with 3 dB and 6 dB of loss on one transmitted polarization, so both
    rows converge on the stronger one under CMA. With the enables on, the re-seed must fire, and the two
    outputs must end on different sent polarizations with the same delay. Every output equals the model
    clock by clock, and each re-seed is checked against the chapter's rule. With stop, RESEED_EN is cleared
    at the end of the clock in which the re-seed starts, and the re-seed must still run to its load."""
    spc = args.spc
    ok = True
    mod = 0
    ncma, ndd = 1600, 1000
    for pdl, delay in cases:
        tag = "pdl%d%s%s" % (pdl, "_late" if delay else "", "_stop" if stop else "")
        nbeat = ncma + ndd
        sym, rx = em.pdl_channel(mod, nbeat * spc, 14.0, pdl, args.seed + int(pdl), delay)
        inp = os.path.join(args.work, tag + ".in")
        write_input(inp, rx, spc)
        trace_path = os.path.join(args.work, tag + ".trace")
        # TRACK_EN low for 100 clocks of DD, which clears V and runs the first-order update there
        ctl = os.path.join(args.work, tag + ".ctl")
        write_ctl(ctl, nbeat + 1200, seed=args.seed + 50 + int(pdl), track_off=(ncma + 411, ncma + 511))
        try:
            out, _ = run_tb(args.bin, args.work, tag,
                            ["+in=" + inp, "+mod=%d" % mod, "+cma=%d" % ncma, "+rde=0",
                             "+dddelay=%d" % decision_delay(spc), "+maxcycles=%d" % (nbeat + 1000),
                             "+recentre=1", "+reseed=1", "+trace=" + trace_path, "+ctl=" + ctl,
                             "+reseed_stop=%d" % stop])
        except RuntimeError as error:
            print("%s: %s: FAIL" % (tag, error))
            ok = False
            continue
        trace = read_trace(trace_path)
        same, _ = model_loop(args, inp, out, trace, mod, tag)
        clocks, _, _, data = read_output(out, spc)
        y = np.concatenate(data, axis=1)
        events = [row[0] for row in trace if row[11]]
        # output beat i left the MEQ in trace clock clocks[i] + 11
        first_event = next((i for i, c in enumerate(clocks) if c + 11 >= events[0]), None) if events else None
        before = polarization_fit(y, sym, first_event - 200, 200, spc) if first_event and first_event >= 200 else None
        after = polarization_fit(y, sym, len(data) - 300, 300, spc)
        rules = [check_reseed_rule(trace, e) for e in events]
        this_ok = (same and len(events) >= 1 and before is not None and before[0][1] == before[1][1]
                   and after[0][1] != after[1][1] and after[0][2] == after[1][2] and all(r[0] for r in rules))
        if stop:
            # the event of a re-seed that started in V is in V + 6
            at = {row[0]: row for row in trace}
            enable = [at[e - k][13] for e in events for k in range(6) if e - k in at]
            this_ok = this_ok and len(events) == 1 and enable == [0] * 6 and at[events[0] - 6][13] == 1
            print("%s: RESEED_EN from the start of the re-seed to its event %s: %s" % (
                tag, enable[::-1], "ok" if this_ok else "FAIL"))
        for _, text in rules:
            print("%s re-seed against the chapter: %s" % (tag, text))
        show = lambda fit: "X on %d, Y on %d, delays %d and %d symbols (%.1f / %.1f dB)" % (
            fit[0][1], fit[1][1], fit[0][2], fit[1][2], fit[0][0], fit[1][0])
        print("%s: %.0f dB, delay %.1f symbols, re-seeds at clocks %s; 200 beats before the first: %s; last 300 "
              "beats: %s: %s" % (tag, pdl, delay, events, show(before) if before else "-", show(after),
                                  "ok" if this_ok else "FAIL"))
        ok = ok and this_ok
    return ok


def check_pdl_late(args):
    """The 6 dB case with the signal 0.7 symbols late, so the X row's centroid sits off the centre tap and
    the Y row has to be reversed about another point than tap 7 to keep the delay of the X output."""
    return check_pdl(args, cases=((6.0, 0.7),))


def check_reseed_stop(args):
    """The 6 dB case with RESEED_EN cleared as the re-seed starts."""
    return check_pdl(args, cases=((6.0, 0.0),), stop=True)


def check_drift(args):
    """A common delay that walks from 0 to +3.3 symbols and on to -3.3 symbols, with the DGD swinging between
    0.1 and 0.7 symbols, over 20,000 beats (CMA, then DD from the middle of the run). The tap centroid walks
    both ways, so the taps are shifted in both directions and the offset reaches both limits, where a further
    shift is due and tap_limit is raised. Every output equals the model clock by clock, and the output beats
    within 64 clocks of each shift are counted separately."""
    spc = args.spc
    mod = 0
    nbeat = 20000
    ncma = nbeat // 2
    count = nbeat * spc
    amp = 3.3
    delay = lambda t: np.interp(t / count, [0, 0.05, 0.35, 0.45, 0.85, 1.0], [0, 0, amp, amp, -amp, -amp])
    dgd = lambda t: 0.4 + 0.3 * np.sin(2 * np.pi * 3 * t / count)
    sym, rx = em.drift_channel(mod, count, 14.0, delay, dgd, args.seed + 21)
    inp = os.path.join(args.work, "drift.in")
    write_input(inp, rx, spc)
    trace_path = os.path.join(args.work, "drift.trace")
    # both gains at 1.0 and TRACK_EN 1, so V is shifted with the taps in DD
    ctl = os.path.join(args.work, "drift.ctl")
    write_ctl(ctl, nbeat + 1200)
    out, _ = run_tb(args.bin, args.work, "drift",
                    ["+in=" + inp, "+mod=%d" % mod, "+cma=%d" % ncma, "+rde=0",
                     "+dddelay=%d" % decision_delay(spc), "+maxcycles=%d" % (nbeat + 1000),
                     "+recentre=1", "+reseed=1", "+trace=" + trace_path, "+ctl=" + ctl])
    trace = read_trace(trace_path)
    same, bad = model_loop(args, inp, out, trace, mod, "drift")
    clocks, _, _, data = read_output(out, spc)
    out_clocks = set(int(c) + 11 for c in clocks)

    shifts = []
    offset = 0
    for row in trace:
        if row[8] and row[1] and row[9] != offset:
            shifts.append((row[0], offset, row[9]))
            offset = row[9]
    limits = [trace[i][0] for i in range(1, len(trace)) if trace[i][10] and not trace[i - 1][10]]
    limit_offsets = [next(r[9] for r in reversed(trace[:i + 1]) if r[8]) for i in range(1, len(trace))
                     if trace[i][10] and not trace[i - 1][10]]
    near = set()
    for clock, _, _ in shifts:
        near.update(c for c in range(clock - 64, clock + 65) if c in out_clocks)
    near_bad = [c for c in bad["beat"] if c in near]

    # each shift and each rising tap_limit against the chapter's bands, from the set 11 clocks before the result
    at = {row[0]: row for row in trace}
    rule_bad = []
    for clock, before, after in shifts:
        source = at.get(clock - 13)
        meas = tap_measures(source[15:135]) if source and source[8] else None
        late = meas and meas["pair_m1"] > 2 * meas["pair_m0"]
        early = meas and meas["pair_m1"] < -2 * meas["pair_m0"]
        if not ((after > before and late) or (after < before and early)):
            rule_bad.append(clock)
    for clock, offset_then in zip(limits, limit_offsets):
        source = at.get(clock - 12)
        meas = tap_measures(source[15:135]) if source and source[8] else None
        beyond = meas and ((offset_then == 2 and meas["pair_m1"] > 2 * meas["pair_m0"])
                           or (offset_then == -2 and meas["pair_m1"] < -2 * meas["pair_m0"]))
        if not beyond:
            rule_bad.append(clock)
    downs = sum(1 for _, a, b in shifts if b > a)
    ups = sum(1 for _, a, b in shifts if b < a)
    fit = polarization_fit(np.concatenate(data, axis=1), sym, len(data) - 300, 300, spc)
    this_ok = (same and downs >= 2 and ups >= 2 and 2 in limit_offsets and -2 in limit_offsets and not near_bad
               and not rule_bad)
    print("drift: shifts (clock, offset before, after) %s; tap_limit raised at clocks %s with offsets %s; "
          "%d shifts and limits against the chapter's bands, %d wrong; %d output beats within 64 clocks of a "
          "shift, %d differ from the model; last 300 beats X on %d, Y on %d (%.1f / %.1f dB): %s" % (
              shifts, limits, limit_offsets, len(shifts) + len(limits), len(rule_bad), len(near), len(near_bad),
              fit[0][1], fit[1][1], fit[0][0], fit[1][0], "ok" if this_ok else "FAIL"))
    return this_ok


def check_limit_clear(args):
    """RECENTRE_EN cleared while tap_limit is high. The delay walks to +3.3 symbols under CMA and stays there,
    so the offset reaches +2 and tap_limit rises. The testbench then clears RECENTRE_EN alone, as a COMMIT
    does, sets it again 100 clocks later, and once tap_limit is back clears it together with acq_restart, as
    ACQ_START does. tap_limit must still be high in the first clock with RECENTRE_EN low and low in the
    next, and every output equals the model clock by clock."""
    spc = args.spc
    mod = 0
    nbeat = 9000
    count = nbeat * spc
    amp = 3.3
    delay = lambda t: np.interp(t / spc, [0, 400, 6400, nbeat], [0, 0, amp, amp])
    dgd = lambda t: np.full_like(t, 0.4)
    sym, rx = em.drift_channel(mod, count, 14.0, delay, dgd, args.seed + 23)
    inp = os.path.join(args.work, "limit_clear.in")
    write_input(inp, rx, spc)
    trace_path = os.path.join(args.work, "limit_clear.trace")
    ctl = os.path.join(args.work, "limit_clear.ctl")
    write_ctl(ctl, nbeat + 1200)
    try:
        out, _ = run_tb(args.bin, args.work, "limit_clear",
                        ["+in=" + inp, "+mod=%d" % mod, "+cma=1000000", "+maxcycles=%d" % (nbeat + 1000),
                         "+recentre=1", "+reseed=1", "+limit_wait=40", "+limit_hold=100", "+trace=" + trace_path,
                         "+ctl=" + ctl])
    except RuntimeError as error:
        print("limit_clear: %s: FAIL" % error)
        return False
    trace = read_trace(trace_path)
    same, _ = model_loop(args, inp, out, trace, mod, "limit_clear")

    # each clock where RECENTRE_EN falls: (clock, acq_restart, tap_limit there, tap_limit in the next clock)
    falls = [(trace[i][0], trace[i][2], trace[i][10], trace[i + 1][10]) for i in range(1, len(trace) - 1)
             if trace[i][1] and not trace[i][12] and trace[i - 1][12]]
    paths = [restart for _, restart, _, _ in falls]
    cleared = all(before == 1 and after == 0 for _, _, before, after in falls)
    this_ok = same and paths == [0, 1] and cleared
    print("limit_clear: RECENTRE_EN falls (clock, acq_restart, tap_limit there, in the next clock) %s: %s" % (
        falls, "ok" if this_ok else "FAIL"))
    return this_ok


def check_hysteresis(args):
    """Recentering on tap sets given by the test (dvk_mup_centre against the model's MUP in open loop). A
    late set shifts the taps down, and an early set that follows before any set within half a symbol must
    not shift them back, because the shift blocks the other direction. After a centred set the early one
    shifts up and blocks down, so the next late set waits for the following centred set. Late sets at
    offset +2 raise tap_limit, hold makes no shift but still releases, and a low RECENTRE_EN makes none.
    The sets come one at a time, 20 clocks apart, so that each result counts.
    Every output equals the model clock by clock."""
    def tap_set(first):
        # X row on filter 0 and Y row on filter 3, so the set is never singular
        parts = [0] * 120
        for tap in (first, first + 1) if first != 7 else (7,):
            for f in (0, 3):
                parts[2 * (f * 15 + tap)] = 512
        return parts

    shapes = {"centred": tap_set(7), "late": tap_set(10), "band": tap_set(8), "early": tap_set(3)}
    # (clock, shape, algorithm, RECENTRE_EN); CMA is state 4 and algorithm 1, hold state 0 and algorithm 0
    plan = [(0, "centred", 1, 1), (20, "late", 1, 1), (50, "band", 1, 1), (70, "early", 1, 1), (90, "early", 1, 1),
            (110, "centred", 1, 1), (130, "early", 1, 1), (150, "late", 1, 1), (170, "late", 1, 1),
            (190, "centred", 1, 1), (210, "late", 1, 1), (230, "late", 1, 1), (250, "late", 1, 1),
            (270, "centred", 1, 1), (290, "early", 0, 1), (310, "centred", 0, 1), (330, "late", 1, 0),
            (350, "early", 1, 1)]
    blocked = {70, 90, 150, 170}
    shifting = {20: 1, 130: -1, 210: 1, 230: 1, 350: -1}
    limited = {250}
    quiet = {50, 290, 330}
    events = {clock: (shape, alg, recentre) for clock, shape, alg, recentre in plan}
    length = 400
    rtl_lines, model_lines = [], []
    alg, recentre = 1, 1
    for clock in range(length):
        shape = None
        if clock in events:
            shape, alg, recentre = events[clock]
        parts = shapes[shape] if shape else [0] * 120
        valid = 1 if shape else 0
        rtl_lines.append("%d %d 1 %d %s" % (alg, recentre, valid, " ".join(map(str, parts))))
        model_lines.append("%d %d 1 %d %s" % (4 if alg else 0, recentre, valid, " ".join(map(str, parts))))
    inp = os.path.join(args.work, "hysteresis.in")
    with open(inp, "w") as handle:
        handle.write("\n".join(rtl_lines) + "\n")
    out = os.path.join(args.work, "hysteresis.out")
    res = subprocess.run([args.bin, "+in=" + inp, "+out=" + out] + coverage_file("eq_hysteresis"),
                         capture_output=True, text=True, timeout=600)
    if res.returncode != 0:
        print("hysteresis: testbench stopped: %s" % res.stderr.strip()[-400:])
        return False
    with open(out) as handle:
        rtl = [[int(v) for v in line.split()] for line in handle]
    rows = refmodel.run("mup_centre", args.spc, 0, model_lines, [], os.path.join(args.work, "hysteresis_model"))
    if len(rtl) != length:
        print("hysteresis: %d output lines for %d clocks" % (len(rtl), length))
        return False

    # the model's strobe and offset in clock c follow the RTL's event and offset register of c - 1
    differ = []
    for clock in range(1, length):
        strobe, model_offset, limit, reseed = (int(v) for v in rows[clock][:4])
        _, _, _, _, _, offset, event, rtl_limit, rtl_reseed = rtl[clock - 1]
        if strobe != event or (strobe and model_offset != offset) or limit != rtl[clock][7] \
                or reseed != rtl[clock][8]:
            differ.append(clock)

    # decisions in the clock of each set's result
    wrong = []
    for clock, shape, _, _ in plan:
        _, down, up, _, _, _, _, _, _ = rtl[clock + 11]
        moved = down - up
        if clock in blocked or clock in quiet or clock in limited:
            ok = moved == 0
        elif clock in shifting:
            ok = moved == shifting[clock]
        else:
            ok = moved == 0
        if clock in limited:
            ok = ok and rtl[clock + 12][7] == 1
        if not ok:
            wrong.append((clock, shape, moved))
    shifts = [(row[0], row[1] - row[2]) for row in rtl if row[1] or row[2]]
    this_ok = not differ and not wrong and len(shifts) == len(shifting)
    print("hysteresis: shifts (clock, direction) %s; %d sets against the bands and the block, wrong %s; %d "
          "clocks differ from the model%s: %s" % (
              shifts, len(plan), wrong, len(differ), " (first at %d)" % differ[0] if differ else "",
              "ok" if this_ok else "FAIL"))
    return this_ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--conv-mods", default="", help="conv for these modulations only, all by default")
    parser.add_argument("checks", nargs="+",
                        choices=["exact", "conv", "snr", "latency", "pairing", "fallback", "restart", "pdl",
                                 "pdl_late", "reseed_stop", "drift", "limit_clear", "hysteresis", "suspect"])
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    ok = True
    for check in args.checks:
        ok = {"exact": check_exact, "conv": check_conv, "snr": check_snr, "latency": check_latency,
              "pairing": check_pairing, "fallback": check_fallback, "restart": check_restart, "pdl": check_pdl,
              "pdl_late": check_pdl_late, "reseed_stop": check_reseed_stop, "drift": check_drift,
              "limit_clear": check_limit_clear, "hysteresis": check_hysteresis,
              "suspect": check_suspect}[check](args) and ok
    if not ok:
        print("FAIL", " ".join(args.checks))
        return 1
    print("PASS", " ".join(args.checks), "SPC=%d" % args.spc)
    return 0


if __name__ == "__main__":
    sys.exit(main())
