#!/usr/bin/env python3
"""CPR unit test against the reference model: random channels and directed unwrap steps."""
import math
import os
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "model"))
import chan  # noqa: E402
import cpr_stim  # noqa: E402
import refmodel  # noqa: E402
import scale_rule  # noqa: E402

SPC = int(os.environ.get("SPC", "8"))
SEED = int(os.environ.get("SEED", "1"))
BUILD = os.path.join(os.environ.get("BUILD", "build"), "cpr")


def coverage_file(name):
    """The run's coverage file when the Makefile builds with coverage."""
    if not os.environ.get("COV_VFLAGS"):
        return []
    return [f"+verilator+coverage+file+{os.environ['COV_DIR']}/{name}.dat"]


# random initial state, drawn from SEED, which the outputs still show in the
# first two clocks of the power-up reset
X_FLAGS = ["--x-assign", "unique", "--x-initial", "unique"]
RAND_ARGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
POWER_UP = 2

# phase-search widths built and run; the mutant runner takes 32 only
PHASES = [int(v) for v in os.environ.get("CPR_PHASES", "32 16").split()]
TESTS = 32
GRAD = min(SPC, 16)
BEATS = 1500
RESTART = 300
SNR_DB = {0: 12.0, 1: 19.0, 2: 25.0}
NAMES = {0: "QPSK", 1: "16QAM", 2: "64QAM"}
LINEWIDTH = 200e3
BAUD = 38.4e9
PA_LATENCY = 37 + (int(math.log2(SPC)) + 1) // 2
# m_scale is compared from the clock after the CPR's own reset ends
SCALE_FROM = 6


def clog2(v):
    return int(math.ceil(math.log2(v)))


def latencies(tests=TESTS):
    lp, lb = clog2(SPC), clog2(tests)
    dec = 5 + (lp + 1) // 2 + 1 + (lb + 1) // 2
    main = dec + 1 + (lp + 2) // 2 + 4
    return dec, main


def q_func(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def build_command(tests):
    obj = os.path.join(BUILD, "obj" if tests == 32 else f"obj{tests}")
    rtl = ["rtl/dvk_cpr.v"] + sorted(
        os.path.join("rtl", f) for f in os.listdir("rtl") if f.startswith("dvk_cpr_"))
    rtl += ["rtl/dvk_delay.v", "rtl/dvk_foe_sincos.v", "rtl/dvk_rnd_sat.v", "rtl/dvk_sat.v",
            "rtl/dvk_ram_1r1w.v", "rtl/dvk_ted_cordic.v", "rtl/dvk_ted_atan.v", "rtl/dvk_frm_seq.v",
            "rtl/dvk_dmp_tree.v"]
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-Irtl", f"+define+TB_SPC={SPC}", *os.environ.get("COV_VFLAGS", "").split(), *X_FLAGS,
           f"+define+TB_QAM64={int(tests == 32)}", "--top-module", "tb_cpr",
           "-Mdir", obj, "-o", "tb_cpr", "-j", os.environ.get("CPR_BUILD_JOBS", "0"), "--output-split", "3000",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    cmd += rtl + ["dv/sva/dvk_cpr_sva.sv", "dv/unit/cpr/tb_cpr.sv"]
    return cmd, os.path.join(obj, "tb_cpr")


def build():
    # both phase-search widths side by side
    jobs = {tests: build_command(tests) for tests in PHASES}
    procs = {tests: subprocess.Popen(cmd, stdout=subprocess.DEVNULL)
             for tests, (cmd, _) in jobs.items()}
    for tests, proc in procs.items():
        if proc.wait() != 0:
            raise RuntimeError(f"build of the B={tests} testbench failed")
    return {tests: binary for tests, (_, binary) in jobs.items()}


def hexword(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (k * width)
    return f"{word:x}"


def symbols(rng, mod, count):
    m = cpr_stim.LEVEL_BITS[mod]
    d = cpr_stim.GRID[mod]
    li = rng.integers(0, 1 << m, size=count)
    lq = rng.integers(0, 1 << m, size=count)
    return ((2 * li - ((1 << m) - 1)) * d + 1j * (2 * lq - ((1 << m) - 1)) * d), li, lq


def scenario(rng, mod):
    """Transmitted symbols, received beats, phasors, suspects and valid pattern."""
    n = BEATS * SPC
    tx, li, lq = zip(*[symbols(rng, mod, n) for _ in range(2)])
    sigma_pn = math.sqrt(2 * math.pi * LINEWIDTH / BAUD)
    phase = np.cumsum(rng.normal(0, sigma_pn, n))
    phase += 2 * math.pi * np.arange(n) / 2500.0
    phase[n // 3:] += 0.5
    phase[2 * n // 3:] -= 0.45
    rx = np.zeros((BEATS, 2, SPC), dtype=complex)
    es = np.mean(np.abs(tx[0]) ** 2)
    sigma = math.sqrt(es / (2 * 10 ** (SNR_DB[mod] / 10)))
    for pol in range(2):
        y = tx[pol] * np.exp(1j * phase)
        y += rng.normal(0, sigma, n) + 1j * rng.normal(0, sigma, n)
        y_i = np.clip(np.round(np.real(y)), -512, 511)
        y_q = np.clip(np.round(np.imag(y)), -512, 511)
        rx[:, pol, :] = (y_i + 1j * y_q).reshape(BEATS, SPC)
    addr = rng.integers(0, 1024, size=(BEATS, GRAD))
    phasors = cpr_stim.COS[addr] - 1j * cpr_stim.SIN[addr]
    suspects = (rng.random(BEATS) < 0.02).astype(int)
    return tx, li, lq, rx, phasors, suspects, sigma


def write_stimulus(path, mod, rx, phasors, suspects, rng, restart=None, side=None, dry=False):
    """One line per clock. side gives MODE.PILOTS, PA_LEN, the timebase each beat presents
    (held through the idle clocks after it), the chance of a slip request per clock, CPR_CTRL
    as (WJ_EN, WJ_THR), MODE.PILOTS and PA_LEN from the restart clock on ("after"), and
    seq_state, sig_pow and noise_var by clock ("scale", LOCKED without a DMP measure if absent).
    dry draws the same random numbers and writes nothing."""
    side = side or {}
    pilots = int(side.get("pilots", 0))
    pa_len = int(side.get("pa_len", 0))
    wj_en, wj_thr = side.get("wj", (0, 6))
    timebase = side.get("tb")
    slip_rate = side.get("slip_rate", 0.0)
    scale_ports = side.get("scale", lambda clock: (9, 0, 0))
    beats = rx.shape[0]
    lines = []
    arrival = []
    ports = []
    restart_clock = None
    port = (0, 0, 0, 0, 0)

    def extra(clear=False):
        slip = (0, 0, 0)
        if not clear and slip_rate and rng.random() < slip_rate:
            slip = (1, int(rng.integers(0, 2)), int(rng.integers(0, 4)))
        off0, off1, swap, conj, sync = port
        ports.append(port)
        state, sig_pow, noise_var = scale_ports(len(ports) - 1)
        return (f" {slip[0]} {slip[1]} {slip[2]} {pilots} {pa_len:x} {(off1 << 13) | off0:x}"
                f" {swap} {conj} {sync} {wj_en} {wj_thr:x} {state:x} {sig_pow:x} {noise_var:x}")

    for _ in range(4):
        lines.append(f"1 0 {mod} 0 0 0 0 0" + extra(True))
    lines.append(f"0 0 {mod} 0 0 0 0 0" + extra(True))
    beat = 0
    clock = len(lines)
    while beat < beats:
        if beat == restart and restart_clock is None:
            restart_clock = clock
            # MODE reaches the unit in the clock of acq_restart, as ACQ_START sends it
            pilots, pa_len = side.get("after", (pilots, pa_len))
            lines.append(f"0 1 {mod} 1 0 0 0 0" + extra())
        elif rng.random() < 0.25:
            lines.append(f"0 0 {mod} 0 0 0 0 0" + extra())
        elif dry:
            if timebase is not None:
                port = tuple(int(v) for v in timebase[beat])
            extra()
            beat += 1
        else:
            data = []
            for pol in range(2):
                for lane in range(SPC):
                    v = rx[beat, pol, lane]
                    data.append((int(np.imag(v)) & 0x3FF) << 10 | (int(np.real(v)) & 0x3FF))
            ph = [((int(np.imag(p)) & 0xFFF) << 12) | (int(np.real(p)) & 0xFFF)
                  for p in phasors[beat]]
            first = restart if restart is not None and beat >= restart else 0
            number = (beat - first) % (8192 // SPC)
            if timebase is not None:
                port = tuple(int(v) for v in timebase[beat])
            lines.append(f"0 0 {mod} 1 {suspects[beat]} {number:x} "
                         f"{hexword(data, 20)} {hexword(ph, 24)}" + extra())
            arrival.append(clock)
            beat += 1
        clock += 1
    for _ in range(80):
        lines.append(f"0 0 {mod} 0 0 0 0 0" + extra())
    if dry:
        return None, None, None
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return arrival, restart_clock, ports


def unpack(word, count, width):
    out = []
    for k in range(count):
        v = (word >> (k * width)) & ((1 << width) - 1)
        out.append(v - (1 << width) if v >> (width - 1) else v)
    return out


def complex_words(word, count, width):
    parts = unpack(word, 2 * count, width)
    return np.array([parts[2 * k] + 1j * parts[2 * k + 1] for k in range(count)])


def model_lines(stim):
    """The testbench's stimulus file as unit-driver lines (option tb)."""
    lines = []
    with open(stim) as handle:
        for text in handle:
            f = text.split()
            restart, valid, suspect, beat, data, phasor = (f[1], f[3], f[4], f[5], f[6], f[7])
            slip_valid, slip_pol, slip_turn, pilots, pa_len, offset, swap, conj, sync, wj_en, wj_thr = f[8:19]
            state, sig_pow, noise_var = (int(v, 16) for v in f[19:22])
            sym = unpack(int(data, 16), 4 * SPC, 10)
            ph = unpack(int(phasor, 16), 2 * GRAD, 12)
            offset = int(offset, 16)
            lines.append(f"{int(restart, 16)} {int(valid, 16)} {int(beat, 16)} {int(suspect, 16)} "
                         + " ".join(str(v) for v in sym + ph)
                         + f" {int(slip_valid, 16)} {int(slip_pol, 16)} {int(slip_turn, 16)}"
                         + f" {int(pilots, 16)} {int(pa_len, 16)} {offset & 0x1FFF} {offset >> 13}"
                         + f" {int(swap, 16)} {int(conj, 16)} {int(sync, 16)} {int(wj_en, 16)} {int(wj_thr, 16)}"
                         + f" {state} {sig_pow} {noise_var}")
    return lines


def sections(values):
    """Fields of a model line split at its markers: symbols, then d, j and w when present."""
    marks = [k for k, v in enumerate(values) if v in ("d", "j", "w")] + [len(values)]
    parts = {"sym": values[9:marks[0]]}
    for at, stop in zip(marks[:-1], marks[1:]):
        parts[values[at]] = values[at + 1:stop]
    return parts


def parse_model(rows):
    """Main, decision and residual outputs of the model keyed by clock, and the gains of every
    clock. A main beat is (beat number, suspect, mode, turn tag, symbols, jump flags, winners or
    None)."""
    main, dec, res = {}, {}, {}
    scale = []
    for cycle, values in enumerate(rows):
        if len(values) < 3 or values[-3] != "s":
            raise SystemExit(f"FAIL cpr: model line {cycle} without its gains")
        scale.append(int(values[-2]) | int(values[-1]) << 14)
        values = values[:-3]
        parts = sections(values)
        if values[8] == "1":
            res[cycle] = int(values[3]) & 0xFFFF
        if values[0] == "1":
            sym = [int(v) for v in parts["sym"]]
            out = np.array([sym[2 * k] + 1j * sym[2 * k + 1] for k in range(2 * SPC)]).reshape(2, SPC)
            jump = np.array([int(v) for v in parts["j"]]).reshape(2, SPC)
            winners = np.array([int(v) for v in parts["w"]]).reshape(2, SPC) if "w" in parts else None
            main[cycle] = (int(values[1]), int(values[2]), int(values[6]), int(values[7]), out, jump, winners)
        if values[4] == "1":
            d = [int(v) for v in parts["d"]]
            dd = np.array([d[4 * k] + 1j * d[4 * k + 1] for k in range(2 * GRAD)]).reshape(2, GRAD)
            ph = np.array([d[4 * k + 2] + 1j * d[4 * k + 3] for k in range(2 * GRAD)]).reshape(2, GRAD)
            dec[cycle] = (int(values[5]), dd, ph)
    return main, dec, res, scale


def model_outputs(stim, mod, tests, name):
    options = ["restart", "tb", "scale"] + ([] if tests == 32 else ["noqam64"])
    rows = refmodel.run("cpr", SPC, mod, model_lines(stim), options, os.path.join(BUILD, name))
    return parse_model(rows)


def by_beat(rows, restart, restart_clock):
    # beat index of every output: outputs after the restart start again from the restart beat
    table = {}
    count = {0: 0, 1: 0}
    for cycle in sorted(rows):
        after = int(restart_clock is not None and cycle > restart_clock)
        first = restart if after else 0
        table[first + count[after]] = (cycle, rows[cycle])
        count[after] += 1
    return table


def rtl_outputs(resp):
    main, dec, res, scale = {}, {}, {}, {}
    with open(resp) as handle:
        for line in handle:
            f = line.split()
            cycle = int(f[0])
            scale[cycle] = int(f[14], 16) if all(c in "0123456789abcdef" for c in f[14]) else -1
            if cycle < POWER_UP:
                continue
            if f[1] == "1":
                jump = int(f[13], 16)
                main[cycle] = (int(f[2], 16), int(f[3]), int(f[4]), int(f[12], 16),
                               complex_words(int(f[5], 16), 2 * SPC, 10).reshape(2, SPC),
                               np.array([(jump >> k) & 1 for k in range(2 * SPC)]).reshape(2, SPC))
            if f[6] == "1":
                dec[cycle] = (int(f[7], 16), complex_words(int(f[8], 16), 2 * GRAD, 10).reshape(2, GRAD),
                              complex_words(int(f[9], 16), 2 * GRAD, 12).reshape(2, GRAD))
            if f[11] == "1":
                res[cycle] = int(f[10], 16)
    return main, dec, res, scale


class Replayed(Exception):
    """A case of an earlier part whose stimulus was drawn and not run."""


# set while the cases of earlier parts are drawn again without running
REPLAY = False


def simulate(binary, name, mod, rx, phasors, suspects, rng, restart, tests, side=None):
    stim = os.path.join(BUILD, f"stim_{name}.txt")
    resp = os.path.join(BUILD, f"resp_{name}.txt")
    if REPLAY:
        write_stimulus(stim, mod, rx, phasors, suspects, rng, restart, side, dry=True)
        raise Replayed(name)
    arrival, restart_clock, ports = write_stimulus(stim, mod, rx, phasors, suspects, rng, restart, side)
    pilots = bool((side or {}).get("pilots", 0))
    exp_main, exp_dec, exp_res, exp_scale = model_outputs(stim, mod, tests, name)
    fails = 0
    if binary is None:
        print(f"{name}: model only, no testbench binary")
    else:
        run = subprocess.run([binary, f"+in={stim}", f"+out={resp}", "+max_cycles=200000", *RAND_ARGS,
                              *coverage_file(f"cpr_b{tests}_{name}")],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        # an assertion or the watchdog stops the testbench
        if run.returncode != 0:
            print("\n".join(run.stdout.splitlines()[-10:]))
            print(f"FAIL cpr {name}: testbench stopped with status {run.returncode}")
            sys.exit(1)
    lat_dec, lat_main = latencies(tests)
    main = by_beat(exp_main, restart, restart_clock)
    dec = by_beat(exp_dec, restart, restart_clock)
    res = by_beat(exp_res, restart, restart_clock)

    # the model's latency against the chapter's, before any restart
    ahead = -(-16 // SPC)
    ahead_dec = (GRAD + 15) // SPC
    ahead_pa = -(-319 // SPC)

    def away(table, k, latency, after=False):
        return [m for m, (cycle, _) in table.items()
                if (restart is None or (m >= restart) == after) and cycle != arrival[m + k] + latency]
    late = away(main, ahead_pa, PA_LATENCY) if pilots else away(main, ahead, lat_main)
    late += away(dec, ahead_dec, lat_dec) + away(res, ahead, lat_main)
    if restart is not None:
        pilots_after = bool((side or {}).get("after", (pilots, 0))[0])
        late += (away(main, ahead_pa, PA_LATENCY, True) if pilots_after else away(main, ahead, lat_main, True))
        late += away(dec, ahead_dec, lat_dec, True) + away(res, ahead, lat_main, True)
    if late:
        print(f"{name}: {len(late)} model outputs away from the chapter's latency, first beat {late[0]}")
        fails += 1
    context = {"arrival": arrival, "ports": ports, "restart_clock": restart_clock, "res": res, "scale": exp_scale}
    if binary is None:
        return fails, {m: v[1][4] for m, v in main.items()}, main, dec, context

    got_main, got_dec, got_res, got_scale = rtl_outputs(resp)

    # m_scale in every clock after reset; the testbench writes it when it changes
    level, wrong = None, []
    for cycle, value in enumerate(exp_scale):
        level = got_scale.get(cycle, level)
        if cycle >= SCALE_FROM and level != value:
            wrong.append((cycle, value, level))
    if wrong:
        cycle, value, level = wrong[0]
        print(f"{name}: m_scale differs in {len(wrong)} clocks, first at clock {cycle}: "
              f"{level if level is None or level < 0 else hex(level)}/{value:#x}")
        fails += 1
    if len(got_main) != len(main) or len(got_dec) != len(dec) or len(got_res) != len(res):
        print(f"{name}: count main {len(got_main)}/{len(main)} dec {len(got_dec)}/{len(dec)}"
              f" res {len(got_res)}/{len(res)}")
        fails += 1
    outputs = {}
    for m, (cycle, (bnum, susp, mode, turn, out, jump, _)) in main.items():
        g = got_main.get(cycle)
        if g is None:
            if fails < 5:
                print(f"{name}: main beat {m} missing at clock {cycle}")
            fails += 1
            continue
        outputs[m] = g[4]
        if g[:4] != (bnum, susp, mode, turn) or not np.array_equal(g[4], out) or not np.array_equal(g[5], jump):
            if fails < 5:
                print(f"{name}: main beat {m} at clock {cycle} differs: beat {g[0]}/{bnum} suspect "
                      f"{g[1]}/{susp} mode {g[2]}/{mode} turn {g[3]:x}/{turn:x}"
                      f" data equal {np.array_equal(g[4], out)} jump equal {np.array_equal(g[5], jump)}")
            fails += 1
    for m, (cycle, value) in res.items():
        if got_res.get(cycle) != value:
            if fails < 5:
                print(f"{name}: residual of beat {m} at clock {cycle}: {got_res.get(cycle)}/{value}")
            fails += 1
    for m, (cycle, (bnum, dd, ph)) in dec.items():
        g = got_dec.get(cycle)
        if g is None:
            if fails < 5:
                print(f"{name}: decision beat {m} missing at clock {cycle}")
            fails += 1
            continue
        if g[0] != bnum or not np.array_equal(g[1], dd) or not np.array_equal(g[2], ph):
            if fails < 5:
                print(f"{name}: decision beat {m} differs")
            fails += 1
    return fails, outputs, main, dec, context


def check_mod(binary, mod, rng):
    name = NAMES[mod]
    tx, li, lq, rx, phasors, suspects, sigma = scenario(rng, mod)
    fails, outputs, main, dec, context = simulate(binary, name, mod, rx, phasors, suspects, rng,
                                                  RESTART, TESTS, {"wj": (1, 4)})
    fails += check_jumps(name, main, 4, TESTS, require=False)
    res = context["res"]

    # decision errors against the transmitted symbols, best fixed quadrant
    kept = sorted(m for m in outputs if m >= RESTART)
    n = len(kept) * SPC
    worst = 0.0
    for pol in range(2):
        y = np.concatenate([outputs[m][pol] for m in kept])
        sel = np.concatenate([np.arange(m * SPC, (m + 1) * SPC) for m in kept])
        best_err = n
        for quadrant in range(4):
            yr = y * (1j ** quadrant)
            yi = np.round(np.real(yr)).astype(np.int64)
            yq = np.round(np.imag(yr)).astype(np.int64)
            di, _ = cpr_stim.slice_dim(yi, mod)
            dq, _ = cpr_stim.slice_dim(yq, mod)
            err = int(np.sum((di != li[pol][sel]) | (dq != lq[pol][sel])))
            best_err = min(best_err, err)
        worst = max(worst, best_err / n)
    m_bits = cpr_stim.LEVEL_BITS[mod]
    p_dim = 2 * (1 - 2.0 ** -m_bits) * q_func(cpr_stim.GRID[mod] / sigma)
    theory = 1 - (1 - p_dim) ** 2
    bound = 2 * theory + 2e-3
    if worst > bound:
        print(f"{name}: symbol error rate {worst:.2e} above bound {bound:.2e}")
        fails += 1

    # unwrapping across beats must have happened
    quads = []
    for m in kept:
        quads.append(res[m][1])
    turns = np.array(quads, dtype=np.int64)
    steps = np.abs(((np.diff(turns) + 32768) % 65536) - 32768)
    wraps = int(np.sum(np.diff(turns >> 14) % 4 != 0))
    if wraps < 4 or np.max(steps) > 16384:
        print(f"{name}: residual phase crossed quadrants {wraps} times, largest step {np.max(steps)}")
        fails += 1
    print(f"{name}: {len(main)} beats, {len(dec)} decision beats, SER {worst:.2e} "
          f"(theory {theory:.2e}, bound {bound:.2e}), quadrant crossings {wraps}, "
          f"mismatches {fails}")
    return fails


def scale_gains(stim, qam64=True):
    """Gain registers of every clock from the stimulus by the chapter's rule (Scale normalization)."""
    lines = [text.split() for text in open(stim)]
    block = scale_rule.BLOCK_SYMBOLS // SPC
    gains = [[scale_rule.ONE, scale_rule.ONE] for _ in lines]
    current = [scale_rule.ONE, scale_rule.ONE]
    total, counted, pending, previous = [0, 0], 0, [], 0
    for clock, f in enumerate(lines):
        if pending and pending[0][0] == clock:
            _, new, halve = pending.pop(0)
            current = [(current[p] + new[p] + 1) >> 1 if halve else new[p] for p in range(2)]
        gains[clock] = list(current)
        if f[0] == "1":
            current, total, counted, pending, previous = [scale_rule.ONE, scale_rule.ONE], [0, 0], 0, [], 0
            continue
        mod, valid, suspect = int(f[2], 16), f[3] == "1", f[4] == "1"
        swap, state, sig_pow, noise_var = int(f[14], 16), int(f[19], 16), int(f[20], 16), int(f[21], 16)
        if valid and not suspect:
            parts = unpack(int(f[6], 16), 4 * SPC, 10)
            for p in range(2):
                total[p] += sum(v * v for v in parts[2 * SPC * p:2 * SPC * (p + 1)])
            counted += 1
            if counted == block:
                new = [scale_rule.gain(total[p], scale_rule.target(mod, sig_pow, noise_var, swap, p, qam64))
                       for p in range(2)]
                pending.append((clock + scale_rule.DELAY, new, state == 9))
                total, counted = [0, 0], 0
        entry = state == 1 and previous != 1
        previous = state
        if f[1] == "1" or entry:
            current, total, counted, pending = [scale_rule.ONE, scale_rule.ONE], [0, 0], 0, []
    return [g[0] | g[1] << 14 for g in gains]


def closing_clocks(stim):
    """Clocks of the beats that close a block, before any restart."""
    block = scale_rule.BLOCK_SYMBOLS // SPC
    counted, clocks = 0, []
    for clock, text in enumerate(open(stim)):
        f = text.split()
        if f[0] == "0" and f[3] == "1" and f[4] == "0":
            counted += 1
            if counted % block == 0:
                clocks.append(clock)
    return clocks


def check_scale(binary, rng):
    """The input gains through low, tiny and overdriven blocks (gain limit, saturation of the
    multiply), blocks closed in FRAME and in LOCKED, suspect beats, targets that follow the DMP's
    words and s_tb_swap, an entry to SIGNAL with a measure in flight, and acq_restart."""
    name = "scale"
    mod = 1
    block = scale_rule.BLOCK_SYMBOLS // SPC
    beats = 7 * block
    tx, _, _ = zip(*[symbols(rng, mod, beats * SPC) for _ in range(2)])
    tx = np.array(tx)
    suspects = (rng.random(beats) < 0.02).astype(int)
    suspects[block + 7:block + 40] = 1
    # amplitude per measured block: low, tiny, overdriven, low, normal, then restarted
    counted = np.cumsum(1 - suspects) - 1
    amplitude = np.array([0.88, 0.004, 2.4, 0.6, 1.0, 0.75, 0.9])[np.minimum(counted // block, 6)]
    tilt = np.array([[1.0], [0.8]])
    phase = np.cumsum(rng.normal(0, 0.01, beats * SPC)) + 0.3
    # the tiny block stays under 2^18 in its sum, so its gain is the limit
    sigma = np.repeat(np.where(amplitude < 0.01, 0.3, 4.0), SPC)[None, :]
    y = tx * np.repeat(amplitude, SPC)[None, :] * tilt * np.exp(1j * phase)[None, :]
    y += sigma * (rng.normal(0, 1, y.shape) + 1j * rng.normal(0, 1, y.shape))
    y = np.clip(np.round(y.real), -512, 511) + 1j * np.clip(np.round(y.imag), -512, 511)
    rx = y.reshape(2, beats, SPC).transpose(1, 0, 2)
    addr = rng.integers(0, 1024, size=(beats, GRAD))
    phasors = cpr_stim.COS[addr] - 1j * cpr_stim.SIN[addr]
    restart = 6 * block + block // 2
    # the swap bit changes every 300 beats, the DMP has a measure from the second block on
    timebase = np.zeros((beats, 5), dtype=np.int64)
    timebase[:, 2] = (np.arange(beats) // 300) % 2

    def ports(entry, locked_from=0):
        def at(clock):
            state = 9 if clock >= locked_from else 7
            state = 1 if entry is not None and entry <= clock < entry + 20 else state
            if clock < 3000:
                return state, 0, (40 << 16) | 30
            return state, (900 << 16) | 1100, (20000 << 16) | (250 + clock // 1000)
        return at

    side = {"tb": timebase, "scale": ports(None)}
    saved = rng.bit_generator.state
    # a part that draws this case again must not write over the file of the part that runs it
    stim = os.path.join(BUILD, f"stim_{name}" + (f"_replay{os.getpid()}" if REPLAY else "") + ".txt")
    write_stimulus(stim, mod, rx, phasors, suspects, rng, restart, side)
    # SIGNAL entered 7 clocks after the fourth block closes drops its measure. The first three blocks
    # close in FRAME and load their gains, the later ones close in LOCKED and move them halfway.
    closings = closing_clocks(stim)
    if REPLAY:
        os.remove(stim)
    entry = closings[3] + 7
    rng.bit_generator.state = saved
    side["scale"] = ports(entry, closings[2] + 1)
    fails, _, _, _, context = simulate(binary, name, mod, rx, phasors, suspects, rng, restart, TESTS, side)

    want = scale_gains(stim)
    got = context["scale"]
    wrong = [c for c in range(len(want)) if want[c] != got[c]]
    if wrong:
        c = wrong[0]
        print(f"{name}: model gains differ from the chapter's rule in {len(wrong)} clocks, first at clock {c}: "
              f"{got[c]:#x}/{want[c]:#x}")
        fails += 1
    values = sorted({(g & 0x3FFF, g >> 14) for g in got})
    if scale_rule.MAX not in {v for pair in values for v in pair} or len(values) < 5:
        print(f"{name}: the gains took {len(values)} values {values}, the gain limit not among them")
        fails += 1
    print(f"{name}: {beats} beats, {len(values)} gain pairs {[(hex(a), hex(b)) for a, b in values]}, "
          f"SIGNAL entered at clock {entry}, restart at beat {restart}, mismatches {fails}")
    return fails


def probe_symbols(tests):
    # QPSK symbols whose own first minimum is at test phase b
    grid = np.arange(-510, 511, 3)
    x_i, x_q = (v.ravel() for v in np.meshgrid(grid, grid))
    d, _, _ = cpr_stim.metric(x_i, x_q, 0, tests)
    first = np.argmin(d, axis=1)
    probes = []
    for b in range(tests):
        phase = (b - tests // 2) * 2 * math.pi / (4 * tests)
        ideal = 128 * (1 + 1j) * np.exp(1j * phase)
        dist = np.abs(x_i + 1j * x_q - ideal) + np.where(first == b, 0, 1e9)
        k = int(np.argmin(dist))
        if first[k] != b:
            raise RuntimeError(f"no probe symbol for test phase {b} of {tests}")
        probes.append(x_i[k] + 1j * x_q[k])
    return probes


def winner_plan(tests):
    # steps of B/2, B/2 - 1 and B/2 + 1 up and down from a moving base
    half = tests // 2
    stride = half // 2 - 1
    plan = []
    for cycle in range(SPC):
        base = (cycle * stride) % (half - 1)
        plan.append(base)
        for step in (half, half - 1, half + 1):
            plan += [base + step, base]
    return plan


def directed_beats(tests, rng):
    # A symbol within one LSB of the origin rotates to within two LSB of it at
    # every test phase and scores the same there, so each window's winner is
    # set by the one probe in it. With a probe every 33 symbols the winner
    # changes between two neighbours, one lane further on each time.
    probes = probe_symbols(tests)
    plan = winner_plan(tests)
    lead = 20
    count = lead + 33 * len(plan) + 16 * SPC
    beats = -(-count // SPC)
    small = rng.integers(-1, 2, size=(2, beats * SPC, 2))
    d, _, _ = cpr_stim.metric(small[..., 0].ravel(), small[..., 1].ravel(), 0, tests)
    if np.any(d != d[:, :1]):
        raise RuntimeError("small symbol whose distance depends on the test phase")
    x = small[..., 0] + 1j * small[..., 1]
    for k, b in enumerate(plan):
        x[0, lead + 33 * k] = probes[b]
        x[1, lead + 33 * k] = probes[tests - 1 - b]
    return x.reshape(2, beats, SPC).transpose(1, 0, 2)


def check_directed(binary, tests, rng):
    name = f"directed_B{tests}"
    half = tests // 2
    rx = directed_beats(tests, rng)
    beats = rx.shape[0]
    addr = rng.integers(0, 1024, size=(beats, GRAD))
    phasors = cpr_stim.COS[addr] - 1j * cpr_stim.SIN[addr]
    suspects = np.zeros(beats, dtype=int)
    # the jump flag at B/2 sits between the steps of B/2 - 1 and B/2 after unwrapping
    side = {"wj": (1, half)}
    fails, _, main, dec, _ = simulate(binary, name, 0, rx, phasors, suspects, rng, None, tests, side)

    # The model's winners must show every step at every lane. The first S lanes are
    # also read back from its decision phasors, which must name the same test phase.
    wanted = (-half - 1, -half, -half + 1, half - 1, half, half + 1)
    seen = {}
    tc, ts = cpr_stim.test_phases(tests)
    rot_re = cpr_stim.rnd_sat(np.real(phasors)[..., None] * tc + np.imag(phasors)[..., None] * ts, 10, 12)
    rot_im = cpr_stim.rnd_sat(np.imag(phasors)[..., None] * tc - np.real(phasors)[..., None] * ts, 10, 12)
    wraps = 0
    fails += check_jumps(name, main, half, tests)
    for pol in range(2):
        best = []
        for m in range(min(len(main), len(dec))):
            ph = dec[m][1][2][pol]
            winners = main[m][1][6][pol]
            for j in range(SPC):
                best.append(int(winners[j]))
                if j >= GRAD:
                    continue
                match = np.nonzero((rot_re[m, j] == ph[j].real) & (rot_im[m, j] == ph[j].imag))[0]
                if len(match) != 1 or match[0] != winners[j]:
                    print(f"{name}: decision phasor of beat {m} lane {j} does not name the winner {winners[j]}")
                    fails += 1
        steps = np.diff(np.concatenate([[half], best]))
        wraps += int(np.sum(np.abs(steps) > half))
        for j, step in enumerate(steps):
            if step in wanted:
                seen.setdefault((int(step), j % SPC), 0)
                seen[(int(step), j % SPC)] += 1
    missing = [(s, lane) for s in wanted for lane in range(SPC) if (s, lane) not in seen]
    if missing:
        print(f"{name}: steps not driven (step, lane): {missing[:8]}")
        fails += 1
    at_half = sum(n for (s, _), n in seen.items() if abs(s) == half)
    print(f"{name}: {len(main)} beats, {at_half} steps of exactly B/2, "
          f"{sum(seen.values())} steps within one of B/2, quadrant changes {wraps}, "
          f"mismatches {fails}")
    return fails


def check_jumps(name, main, threshold, tests, enable=True, require=True):
    """The model's jump flags against the chapter's rule applied to its own winners: a lane is
    flagged when its step from the lane before, unwrapped, is at least the threshold."""
    bad = flagged = 0
    blind = [m for m in sorted(main) if main[m][1][6] is not None]
    for pol in range(2):
        last = tests // 2
        for m in blind:
            if m - 1 not in main and m != blind[0]:
                last = tests // 2
            winners, jump = main[m][1][6][pol], main[m][1][5][pol]
            for j in range(SPC):
                step = (int(winners[j]) - last + tests // 2) % tests - tests // 2
                want = int(enable and abs(step) >= threshold)
                bad += int(jump[j]) != want
                flagged += want
                last = int(winners[j])
    if bad or (enable and require and flagged == 0):
        print(f"{name}: {bad} jump flags of the model against the rule, {flagged} flagged")
        return 1
    print(f"{name}: jump flags follow the rule at threshold {threshold} on {len(blind)} beats, {flagged} flagged")
    return 0


def check_restart(binary, tests, rng, restart):
    # A restart while the unwrap stages still hold the steps of dropped beats.
    # Those steps must not reach q_carry, so the beats after the restart
    # start again from quadrant 0.
    name = f"restart_B{tests}"
    rx = directed_beats(tests, rng)
    beats = rx.shape[0]
    addr = rng.integers(0, 1024, size=(beats, GRAD))
    phasors = cpr_stim.COS[addr] - 1j * cpr_stim.SIN[addr]
    suspects = np.zeros(beats, dtype=int)
    fails, _, main, _, _ = simulate(binary, name, 0, rx, phasors, suspects, rng, restart, tests)
    after = sum(1 for m in main if m >= restart)
    if after == 0:
        print(f"{name}: no beat compared after the restart")
        fails += 1
    print(f"{name}: restart at beat {restart} of {beats}, {after} beats compared after it, "
          f"mismatches {fails}")
    return fails

# Pilot-aided cases. Each CPR output carries its own frame, offset by up to 8
# symbols, and the timebase is driven as the FRM drives it: SEARCH (all 0),
# VERIFY (offsets, swap and conjugation found, no sync), SYNC, and back.
PA_SF = 8192
CORNER = {0: 128, 1: 171, 2: 196}
SEQ = {name: np.array(chan.known_signs(seed, count)).T for name, seed, count in
       (("x_train", 0x00E, 64), ("y_train", 0x05C, 64), ("x_pilot", 0x1FF, 254), ("y_pilot", 0x0AA, 254))}


def known_sign(word, pos):
    if pos < 64:
        return SEQ["xy"[word] + "_train"][pos]
    if pos % 32 == 0:
        return SEQ["xy"[word] + "_pilot"][pos // 32 - 2]
    return None


def target_snr_db(mod):
    # Es/N0 at which AWGN theory gives the pre-FEC BER of the accuracy target
    return chan.esn0_for_ber(2e-2, {0: "qpsk", 1: "16qam", 2: "64qam"}[mod])


def frame_case(rng, mod, beats, offsets, swap, conj, plan, restart=None, snr_db=None):
    """Transmitted and received symbols of both outputs and the timebase of every beat.
    offsets[p] is the frame offset of output p against the symbol count before any restart."""
    n = beats * SPC
    m_bits = cpr_stim.LEVEL_BITS[mod]
    d = cpr_stim.GRID[mod]
    sigma_pn = math.sqrt(2 * math.pi * LINEWIDTH / BAUD)
    phase = 1.1 + np.cumsum(rng.normal(0, sigma_pn, n)) + 2 * math.pi * np.arange(n) / 40000.0
    tx = np.zeros((2, n), dtype=complex)
    known = np.zeros((2, n), dtype=bool)
    for p in range(2):
        word = 0 if p == swap else 1
        pos = (np.arange(n) - offsets[p]) % PA_SF
        li = rng.integers(0, 1 << m_bits, size=n)
        lq = rng.integers(0, 1 << m_bits, size=n)
        tx[p] = (2 * li - ((1 << m_bits) - 1)) * d + 1j * (2 * lq - ((1 << m_bits) - 1)) * d
        for s in range(n):
            sign = known_sign(word, int(pos[s]))
            if sign is not None:
                tx[p, s] = CORNER[mod] * (sign[0] + 1j * sign[1])
                known[p, s] = True
    es = np.mean(np.abs(tx[0][~known[0]]) ** 2)
    sigma = math.sqrt(es / (2 * 10 ** ((SNR_DB[mod] if snr_db is None else snr_db) / 10)))
    expect = tx.copy()
    rx = np.zeros((beats, 2, SPC), dtype=complex)
    for p in range(2):
        y = tx[p] * np.exp(1j * phase) + rng.normal(0, sigma, n) + 1j * rng.normal(0, sigma, n)
        if (conj >> p) & 1:
            y = np.conj(y)
            expect[p] = np.conj(tx[p])
        y_i = np.clip(np.round(np.real(y)), -512, 511)
        y_q = np.clip(np.round(np.imag(y)), -512, 511)
        rx[:, p, :] = (y_i + 1j * y_q).reshape(beats, SPC)

    # FRM states by beat: (first beat, state)
    timebase = np.zeros((beats, 5), dtype=np.int64)
    marks = sorted(plan) + [(beats, None)]
    for (start, state), (stop, _) in zip(marks[:-1], marks[1:]):
        for b in range(start, stop):
            shift = restart * SPC if restart is not None and b >= restart else 0
            off = [(offsets[p] - shift) % PA_SF for p in range(2)]
            if state == "search":
                timebase[b] = (0, 0, 0, 0, 0)
            else:
                sync = {"verify": 0, "sync": 3, "half": 1}[state]
                timebase[b] = (off[0], off[1], swap, conj, sync)
    addr = rng.integers(0, 1024, size=(beats, GRAD))
    phasors = cpr_stim.COS[addr] - 1j * cpr_stim.SIN[addr]
    return rx, expect, known, timebase, phasors, sigma


def expected_modes(context, beats, restart):
    """Mode tag of every output beat from the chapter's rule, with the timebase of the second clock
    after each beat's, when the beat leaves the input register."""
    arrival, ports = context["arrival"], context["ports"]
    k_pa = -(-319 // SPC)
    g = -(-640 // SPC) + 2 * k_pa
    run, runs = 0, []
    for b in range(beats):
        if b == restart:
            run = 0
        run = run + 1 if ports[arrival[b] + 2][4] == 3 else 0
        runs.append(run)
    return {m: int(m + k_pa < beats and runs[m + k_pa] >= g) for m in range(beats)}


def genie(rx, expect, offsets, pa_len, beats):
    """Floating-point target: the chapter's pilot estimate with exact angles, taken from the
    channel's own frame and known symbols, interpolated between slots without rounding."""
    n = beats * SPC
    length = max(1, pa_len)
    before, after = length // 2, length - length // 2
    out = np.full((2, n), np.nan, dtype=complex)
    for p in range(2):
        y = rx[:, p, :].reshape(n)
        u = y * np.conj(expect[p])
        starts = np.nonzero((np.arange(n) - offsets[p]) % 32 == 0)[0]
        starts = starts[starts + 32 <= n]
        training = ((starts - offsets[p]) % PA_SF) < 64
        slot_u = np.array([np.mean(u[s:s + 32]) if t else u[s] for s, t in zip(starts, training)])
        theta = np.full(len(starts), np.nan)
        for k in range(before, len(starts) - after):
            theta[k] = np.angle(np.sum(slot_u[k - before:k + after + 1]) - slot_u[k])
        for k in range(len(starts) - 1):
            step = np.angle(np.exp(1j * (theta[k + 1] - theta[k])))
            phase = theta[k] + np.arange(32) * step / 32
            out[p, starts[k]:starts[k] + 32] = y[starts[k]:starts[k] + 32] * np.exp(-1j * phase)
    return out


def symbol_errors(values, want, mod):
    di, _ = cpr_stim.slice_dim(np.round(np.real(values)).astype(np.int64), mod)
    dq, _ = cpr_stim.slice_dim(np.round(np.imag(values)).astype(np.int64), mod)
    wi, _ = cpr_stim.slice_dim(np.round(np.real(want)).astype(np.int64), mod)
    wq, _ = cpr_stim.slice_dim(np.round(np.imag(want)).astype(np.int64), mod)
    return int(np.sum((di != wi) | (dq != wq)))


def check_pilot(binary, name, mod, pa_len, offsets, swap, conj, plan, beats, rng, restart=None, switch=None,
                wj=(0, 6)):
    """switch = (PILOTS, PA_LEN before the restart, PILOTS, PA_LEN from its clock on); pa_len is
    that of the pilot-aided side."""
    snr_db = target_snr_db(mod)
    rx, expect, known, timebase, phasors, sigma = frame_case(rng, mod, beats, offsets, swap, conj, plan,
                                                             restart, snr_db)
    suspects = (rng.random(beats) < 0.005).astype(int)
    switch = switch or (1, pa_len, 1, pa_len)
    side = {"pilots": switch[0], "pa_len": switch[1], "after": switch[2:], "tb": timebase, "wj": wj}
    fails, outputs, main, _, context = simulate(binary, name, mod, rx, phasors, suspects, rng, restart,
                                                TESTS, side)

    # mode tag against the chapter's rule, blind wherever MODE.PILOTS is 0
    def pilots_of(m):
        return switch[0] if restart is None or m < restart else switch[2]

    def ahead_of(m):
        return -(-319 // SPC) if pilots_of(m) else -(-16 // SPC)

    modes = {m: v * pilots_of(m) for m, v in expected_modes(context, beats, restart).items()
             if m + ahead_of(m) < beats}
    if restart is not None:
        # the last K beats before a restart never leave, and those in flight are dropped
        latency = PA_LATENCY if switch[0] else latencies()[1]
        arrival, restart_clock = context["arrival"], context["restart_clock"]
        modes = {m: v for m, v in modes.items()
                 if m >= restart or (m + ahead_of(m) < restart and arrival[m + ahead_of(m)] + latency <= restart_clock)}
    got_modes = {m: v[1][2] for m, v in main.items()}
    wrong = [m for m in modes if got_modes.get(m) != modes[m]]
    if wrong or set(got_modes) != set(modes):
        print(f"{name}: mode tag of the model differs from the chapter's rule at {len(wrong)} beats"
              f" (first {wrong[:3]}), beats {len(got_modes)}/{len(modes)}")
        fails += 1
    pilot_beats = sorted(m for m, v in modes.items() if v)
    if len(pilot_beats) < beats // 4:
        print(f"{name}: only {len(pilot_beats)} pilot-aided beats")
        fails += 1

    # symbol errors of the pilot-aided beats against the transmitted symbols, no quadrant search
    target = genie(rx, expect, offsets, pa_len, beats)
    errors = target_errors = count = 0
    for m in pilot_beats:
        if m not in outputs:
            continue
        for p in range(2):
            sel = slice(m * SPC, (m + 1) * SPC)
            payload = ~known[p][sel]
            errors += symbol_errors(outputs[m][p][payload], expect[p][sel][payload], mod)
            target_errors += symbol_errors(target[p][sel][payload], expect[p][sel][payload], mod)
            count += int(np.sum(payload))
    # the target's error count with room for its own spread
    ser, target_ser = errors / max(count, 1), target_errors / max(count, 1)
    bound = (1.1 * target_errors + 3 * math.sqrt(target_errors) + 3) / max(count, 1)
    p_dim = 2 * (1 - 2.0 ** -cpr_stim.LEVEL_BITS[mod]) * q_func(cpr_stim.GRID[mod] / sigma)
    theory = 1 - (1 - p_dim) ** 2
    if count == 0 or ser > bound:
        print(f"{name}: pilot-aided SER {ser:.2e} above {bound:.2e} (floating-point target {target_ser:.2e})")
        fails += 1
    blind = sum(1 for v in modes.values() if not v)
    print(f"{name}: {snr_db:.2f} dB, PA_LEN {pa_len}, swap {swap}, conj {conj}, offsets {offsets[0]} {offsets[1]}: "
          f"{len(main)} beats, {len(pilot_beats)} pilot-aided, {blind} blind, SER {ser:.2e} on {count} "
          f"payload symbols (floating-point target {target_ser:.2e}, bound {bound:.2e}, AWGN alone {theory:.2e}),"
          f" mismatches {fails}")
    return fails


def check_slip(binary, rng):
    # Blind QPSK with slip requests in about one clock in 40, and a driven timebase that
    # MODE.PILOTS = 0 must ignore: the model's outputs must not change with it.
    name = "slip_blind"
    beats = 900
    rx, _, _, timebase, phasors, _ = frame_case(rng, 0, beats, (5, 13), 1, 2, [(0, "search"), (200, "sync")])
    suspects = (rng.random(beats) < 0.01).astype(int)
    state = rng.bit_generator.state
    side = {"pilots": 0, "pa_len": 8, "tb": timebase, "slip_rate": 0.025}
    fails, _, main, _, context = simulate(binary, name, 0, rx, phasors, suspects, rng, None, TESTS, side)
    rng.bit_generator.state = state
    quiet = dict(side, tb=np.zeros_like(timebase))
    stim = os.path.join(BUILD, f"stim_{name}_quiet.txt")
    write_stimulus(stim, 0, rx, phasors, suspects, rng, None, quiet)
    quiet_main, _, quiet_res, _ = model_outputs(stim, 0, TESTS, name + "_quiet")
    by_clock = {cycle: value for cycle, value in main.values()}
    same = set(quiet_main) == set(by_clock) and all(
        quiet_main[c][:4] == by_clock[c][:4] and np.array_equal(quiet_main[c][4], by_clock[c][4])
        for c in by_clock)
    if not same or quiet_res != {cycle: value for cycle, value in context["res"].values()}:
        print(f"{name}: the timebase changed the model's blind outputs")
        fails += 1
    slips = sum(1 for line in open(os.path.join(BUILD, f"stim_{name}.txt")) if line.split()[8] == "1")
    turns = sorted({v[1][3] for v in main.values()})
    if len(turns) < 8 or any(v[1][2] for v in main.values()):
        print(f"{name}: {len(turns)} distinct turn tags, or a beat tagged pilot-aided")
        fails += 1
    print(f"{name}: {len(main)} beats, {slips} slip requests, {len(turns)} distinct turn tags, "
          f"mismatches {fails}")
    return fails


def restart_slot_cases(binary, rng):
    # acq_restart in pilot-aided traffic next to a slot end. A slot's phasors reach the angle stage
    # 11 clocks after the beat that ends the slot is presented, and the restart falls on each clock
    # from two before to three after that one. Both outputs end their slots in the same beat.
    per_sf = PA_SF // SPC
    offsets = (8, 8)
    plan = [(0, "verify"), (240 // SPC, "sync")]
    fails = 0
    for delta in range(-2, 4):
        state = rng.bit_generator.state
        # the clocks of the beats before the restart do not depend on it
        rx, _, _, timebase, phasors, _ = frame_case(rng, 0, per_sf, offsets, 0, 0, plan, None, target_snr_db(0))
        suspects = (rng.random(per_sf) < 0.005).astype(int)
        side = {"pilots": 1, "pa_len": 15, "tb": timebase}
        arrival, _, _ = write_stimulus(os.path.join(BUILD, "stim_dry.txt"), 0, rx, phasors, suspects, rng, None, side)
        rng.bit_generator.state = state
        clock_of = {clock: beat for beat, clock in enumerate(arrival)}
        ends = [m for m in range(per_sf // 2, per_sf - 64) if (m * SPC + SPC - 1 - offsets[0]) % 32 == 31]
        restart = next(clock_of[arrival[m] + 11 + delta] for m in ends if arrival[m] + 11 + delta in clock_of)
        fails += check_pilot(binary, f"pa_restart_slot{delta:+d}", 0, 15, offsets, 0, 0, plan, per_sf, rng,
                             restart=restart)
    return fails


def pilot_cases(binary, rng):
    per_sf = PA_SF // SPC

    def at(symbols):
        return symbols // SPC

    fails = check_slip(binary, rng)
    # QPSK, PA_LEN 8, outputs 8 apart, sync lost for a while and found again at the same offsets
    fails += check_pilot(binary, "pa_qpsk_len8", 0, 8, (3, 11), 0, 0,
                         [(0, "search"), (at(1024), "verify"), (at(2048), "sync"), (at(12288), "search"),
                          (at(12768), "verify"), (at(13008), "sync")], at(20480), rng)
    # 16QAM, PA_LEN 15, swapped, output 0 conjugated, one output leaves sync
    fails += check_pilot(binary, "pa_16qam_len15", 1, 15, (5000, 4992), 1, 1,
                         [(0, "verify"), (at(320), "sync"), (at(9000), "half"), (at(10200), "sync")],
                         2 * per_sf, rng, wj=(1, 6))
    # QPSK, PA_LEN 1, output 1 conjugated, and an acq_restart in sync
    fails += check_pilot(binary, "pa_qpsk_len1", 0, 1, (8100, 8104), 0, 2,
                         [(0, "verify"), (at(240), "sync"), (per_sf, "search"), (per_sf + at(1600), "verify"),
                          (per_sf + at(1840), "sync")], 2 * per_sf, rng, restart=per_sf)
    # 16QAM, PA_LEN 0 (acts as 1), swapped, both outputs conjugated
    fails += check_pilot(binary, "pa_16qam_len0", 1, 0, (77, 70), 1, 3,
                         [(0, "search"), (at(240), "sync")], per_sf + per_sf // 2, rng)
    # MODE.PILOTS and PA_LEN changed with acq_restart in traffic, both ways, the jump flag on
    fails += check_pilot(binary, "pa_switch_on", 0, 8, (40, 44), 0, 0,
                         [(0, "verify"), (at(240), "sync")], 2 * per_sf, rng, restart=per_sf // 2,
                         switch=(0, 3, 1, 8), wj=(1, 6))
    fails += check_pilot(binary, "pa_switch_off", 1, 15, (6000, 6004), 1, 0,
                         [(0, "verify"), (at(240), "sync")], 2 * per_sf, rng, restart=3 * per_sf // 2,
                         switch=(1, 15, 0, 2), wj=(1, 6))
    fails += restart_slot_cases(binary, rng)
    return fails


def run_part(part, binaries, rng, model_only):
    """The cases of one part, in the order of the whole run, so that every case draws the stimulus it
    draws there."""
    fails = 0
    if part == "channels":
        for mod in (0, 1, 2):
            fails += check_mod(binaries[32], mod, rng)
        for tests in (32, 16):
            if tests not in PHASES:
                print(f"directed_B{tests}: not run, CPR_PHASES={' '.join(map(str, PHASES))}")
                continue
            if binaries.get(tests) is None and not model_only and not REPLAY:
                print(f"directed_B{tests}: no testbench binary given")
                fails += 1
                continue
            fails += check_directed(binaries.get(tests), tests, rng)
        fails += check_scale(binaries[32], rng)
    elif part == "restart":
        # restarts swept over the first quadrant crossings of the step plan
        for restart in range(28, 40):
            fails += check_restart(binaries[32], 32, rng, restart)
    else:
        fails += pilot_cases(binaries[32], rng)
    return fails


# The parts run as tests of their own side by side. A part draws the stimulus of the parts before it
# again without running them, which takes a few seconds a case.
PARTS = ["channels", "restart", "pilot"]
PART_TESTS = {"channels": "cpr", "restart": "cpr_restart", "pilot": "cpr_pilot"}


def replay(part, rng):
    global REPLAY
    REPLAY = True
    try:
        for earlier in PARTS[:PARTS.index(part)]:
            calls = {"channels": 6, "restart": 12}[earlier]
            # each case stops at its simulation, so the part is stepped through case by case
            done = 0
            while done < calls:
                try:
                    run_part_case(earlier, done, rng)
                except Replayed:
                    pass
                done += 1
    finally:
        REPLAY = False


def run_part_case(part, index, rng):
    """One case of the channels or restart part by its place in the part."""
    if part == "restart":
        return check_restart(None, 32, rng, 28 + index)
    if index < 3:
        return check_mod(None, index, rng)
    if index < 5:
        tests = (32, 16)[index - 3]
        if tests in PHASES:
            return check_directed(None, tests, rng)
        return 0
    return check_scale(None, rng)


def main():
    os.makedirs(BUILD, exist_ok=True)
    if os.environ.get("CPR_BUILD_ONLY") == "1":
        build()
        return 0
    # CPR_MODEL_ONLY=1 runs every case through the model alone, without building the design
    model_only = os.environ.get("CPR_MODEL_ONLY") == "1"
    if model_only:
        binaries = {32: None, 16: None}
    elif os.environ.get("CPR_BIN"):
        binaries = {32: os.environ["CPR_BIN"], 16: os.environ.get("CPR_BIN16")}
    else:
        binaries = build()
    if 32 not in binaries:
        print("FAIL cpr: the B=32 build is needed for every check")
        return 1
    rng = np.random.default_rng(SEED)
    fails = 0
    if os.environ.get("CPR_CASES") == "restart_slot":
        fails = restart_slot_cases(binaries[32], rng)
        if fails:
            print("FAIL cpr_restart_slot")
            return 1
        if model_only:
            print("cpr_restart_slot: model only, the design was not run (not a pass)")
            return 2
        print("PASS cpr_restart_slot")
        return 0
    if os.environ.get("CPR_CASES") == "pilot":
        fails = pilot_cases(binaries[32], rng)
        print("FAIL cpr" if fails else "cpr: pilot cases only")
        return 1 if fails else 2
    # CPR_PART runs one part, after drawing the stimulus of the parts before it
    part = os.environ.get("CPR_PART", "")
    if part and part not in PARTS:
        print(f"FAIL cpr: no part {part}, the parts are {' '.join(PARTS)}")
        return 1
    selected = [part] if part else PARTS
    if part:
        replay(part, rng)
    name = PART_TESTS[part] if part else "cpr"
    for each in selected:
        fails += run_part(each, binaries, rng, model_only)
    if "channels" in selected:
        for tests in PHASES:
            lat_dec, lat_main = latencies(tests)
            print(f"latency at P={SPC}, B={tests}: decisions {lat_dec}, main {lat_main} clocks")
    if fails:
        print(f"FAIL {name}")
        return 1
    if model_only:
        print(f"{name}: model only, the design was not run (not a pass)")
        return 2
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
