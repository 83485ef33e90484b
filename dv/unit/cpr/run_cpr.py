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
import cpr_stim  # noqa: E402
import refmodel  # noqa: E402

SPC = int(os.environ.get("SPC", "8"))
SEED = int(os.environ.get("SEED", "1"))
BUILD = os.path.join(os.environ.get("BUILD", "build"), "cpr")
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


def clog2(v):
    return int(math.ceil(math.log2(v)))


def latencies(tests=TESTS):
    lp, lb = clog2(SPC), clog2(tests)
    dec = 3 + (lp + 1) // 2 + 1 + (lb + 1) // 2
    main = dec + 1 + (lp + 2) // 2 + 4
    return dec, main


def q_func(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def build_command(tests):
    obj = os.path.join(BUILD, "obj" if tests == 32 else f"obj{tests}")
    rtl = ["rtl/dvk_cpr.v"] + sorted(
        os.path.join("rtl", f) for f in os.listdir("rtl") if f.startswith("dvk_cpr_"))
    rtl += ["rtl/dvk_foe_sincos.v", "rtl/dvk_rnd_sat.v", "rtl/dvk_sat.v"]
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-Irtl", f"+define+TB_SPC={SPC}",
           f"+define+TB_QAM64={int(tests == 32)}", "--top-module", "tb_cpr",
           "-Mdir", obj, "-o", "tb_cpr", "-j", "0", "--output-split", "3000",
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


def write_stimulus(path, mod, rx, phasors, suspects, rng, restart=None):
    beats = rx.shape[0]
    lines = []
    arrival = []
    restart_clock = None
    for _ in range(4):
        lines.append(f"1 0 {mod} 0 0 0 0 0")
    lines.append(f"0 0 {mod} 0 0 0 0 0")
    beat = 0
    clock = len(lines)
    while beat < beats:
        if beat == restart and restart_clock is None:
            restart_clock = clock
            lines.append(f"0 1 {mod} 1 0 0 0 0")
        elif rng.random() < 0.25:
            lines.append(f"0 0 {mod} 0 0 0 0 0")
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
            lines.append(f"0 0 {mod} 1 {suspects[beat]} {number:x} "
                         f"{hexword(data, 20)} {hexword(ph, 24)}")
            arrival.append(clock)
            beat += 1
        clock += 1
    for _ in range(80):
        lines.append(f"0 0 {mod} 0 0 0 0 0")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return arrival, restart_clock


def unpack(word, count, width):
    out = []
    for k in range(count):
        v = (word >> (k * width)) & ((1 << width) - 1)
        out.append(v - (1 << width) if v >> (width - 1) else v)
    return out


def complex_words(word, count, width):
    parts = unpack(word, 2 * count, width)
    return np.array([parts[2 * k] + 1j * parts[2 * k + 1] for k in range(count)])


def model_outputs(stim, mod, tests, name):
    """Main and decision outputs of the C++ model keyed by clock, from the testbench's own stimulus file."""
    lines = []
    with open(stim) as handle:
        for text in handle:
            rst, restart, _, valid, suspect, beat, data, phasor = text.split()
            sym = unpack(int(data, 16), 4 * SPC, 10)
            ph = unpack(int(phasor, 16), 2 * GRAD, 12)
            lines.append(f"{int(restart, 16)} {int(valid, 16)} {int(beat, 16)} {int(suspect, 16)} "
                         + " ".join(str(v) for v in sym + ph))
    options = ["restart"] + ([] if tests == 32 else ["noqam64"])
    main, dec = {}, {}
    for cycle, f in enumerate(refmodel.run("cpr", SPC, mod, lines, options, os.path.join(BUILD, name))):
        values = f
        if values[0] == "1":
            d_at = values.index("d") if "d" in values else len(values)
            sym = [int(v) for v in values[6:d_at]]
            out = np.array([sym[2 * k] + 1j * sym[2 * k + 1] for k in range(2 * SPC)]).reshape(2, SPC)
            main[cycle] = (int(values[1]), int(values[2]), int(values[3]) & 0xFFFF, out)
        if values[4] == "1":
            d = [int(v) for v in values[values.index("d") + 1:]]
            dd = np.array([d[4 * k] + 1j * d[4 * k + 1] for k in range(2 * GRAD)]).reshape(2, GRAD)
            ph = np.array([d[4 * k + 2] + 1j * d[4 * k + 3] for k in range(2 * GRAD)]).reshape(2, GRAD)
            dec[cycle] = (int(values[5]), dd, ph)
    return main, dec


def simulate(binary, name, mod, rx, phasors, suspects, rng, restart, tests):
    beats = rx.shape[0]
    stim = os.path.join(BUILD, f"stim_{name}.txt")
    resp = os.path.join(BUILD, f"resp_{name}.txt")
    arrival, restart_clock = write_stimulus(stim, mod, rx, phasors, suspects, rng, restart)
    subprocess.run([binary, f"+in={stim}", f"+out={resp}", "+max_cycles=100000"], check=True,
                   stdout=subprocess.DEVNULL)
    lat_dec, lat_main = latencies(tests)
    exp_main, exp_dec = model_outputs(stim, mod, tests, name)
    # beat index of every output: outputs after the restart start again from the restart beat
    main, dec = {}, {}
    for rows, table in ((exp_main, main), (exp_dec, dec)):
        count = {0: 0, 1: 0}
        for cycle in sorted(rows):
            after = int(restart_clock is not None and cycle > restart_clock)
            first = restart if after else 0
            table[first + count[after]] = (cycle, rows[cycle])
            count[after] += 1
    # the model's latency against the chapter's, before any restart
    ahead = -(-16 // SPC)
    ahead_dec = (GRAD + 15) // SPC
    late = [m for m, (cycle, _) in main.items()
            if (restart is None or m < restart) and cycle != arrival[m + ahead] + lat_main]
    late += [m for m, (cycle, _) in dec.items()
             if (restart is None or m < restart) and cycle != arrival[m + ahead_dec] + lat_dec]
    got_main, got_dec = {}, {}
    with open(resp) as handle:
        for line in handle:
            f = line.split()
            cycle = int(f[0])
            if f[1] == "1":
                got_main[cycle] = (int(f[2], 16), int(f[3]), int(f[4]), int(f[5], 16),
                                   int(f[10], 16), int(f[11]))
            if f[6] == "1":
                got_dec[cycle] = (int(f[7], 16), int(f[8], 16), int(f[9], 16))
    fails = 0
    if late:
        print(f"{name}: {len(late)} model outputs away from the chapter's latency, first beat {late[0]}")
        fails += 1
    if len(got_main) != len(main) or len(got_dec) != len(dec):
        print(f"{name}: count main {len(got_main)}/{len(main)} dec {len(got_dec)}/{len(dec)}")
        fails += 1
    outputs = {}
    for m, (cycle, (bnum, susp, res, out)) in main.items():
        g = got_main.get(cycle)
        if g is None:
            if fails < 5:
                print(f"{name}: main beat {m} missing at clock {cycle}")
            fails += 1
            continue
        data = complex_words(g[3], 2 * SPC, 10).reshape(2, SPC)
        outputs[m] = data
        ok = (g[0] == bnum and g[1] == susp and g[2] == 0 and g[5] == 1 and g[4] == res
              and np.array_equal(data, out))
        if not ok:
            if fails < 5:
                print(f"{name}: main beat {m} differs: beat {g[0]}/{bnum} suspect {g[1]}/{susp}"
                      f" res {g[4]:x}/{res:x} data equal {np.array_equal(data, out)}")
            fails += 1
    for m, (cycle, (bnum, dd, ph)) in dec.items():
        g = got_dec.get(cycle)
        if g is None:
            if fails < 5:
                print(f"{name}: decision beat {m} missing at clock {cycle}")
            fails += 1
            continue
        data = complex_words(g[1], 2 * GRAD, 10).reshape(2, GRAD)
        phas = complex_words(g[2], 2 * GRAD, 12).reshape(2, GRAD)
        if g[0] != bnum or not np.array_equal(data, dd) or not np.array_equal(phas, ph):
            if fails < 5:
                print(f"{name}: decision beat {m} differs")
            fails += 1
    return fails, outputs, main, dec


def check_mod(binary, mod, rng):
    name = NAMES[mod]
    tx, li, lq, rx, phasors, suspects, sigma = scenario(rng, mod)
    fails, outputs, main, dec = simulate(binary, name, mod, rx, phasors, suspects, rng,
                                         RESTART, TESTS)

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
        quads.append(main[m][1][2])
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
    fails, _, main, dec = simulate(binary, name, 0, rx, phasors, suspects, rng, None, tests)
    if GRAD != SPC:
        print(f"{name}: the winners are read from the decision lanes, which cover every lane only up to P=16")
        return fails + 1

    # the model's winners, read back from its decision phasors, must show every step at every lane
    wanted = (-half - 1, -half, -half + 1, half - 1, half, half + 1)
    seen = {}
    tc, ts = cpr_stim.test_phases(tests)
    rot_re = cpr_stim.rnd_sat(np.real(phasors)[..., None] * tc + np.imag(phasors)[..., None] * ts, 10, 12)
    rot_im = cpr_stim.rnd_sat(np.imag(phasors)[..., None] * tc - np.real(phasors)[..., None] * ts, 10, 12)
    wraps = 0
    for pol in range(2):
        best = []
        for m in range(min(len(main), len(dec))):
            ph = dec[m][1][2][pol]
            for j in range(SPC):
                match = np.nonzero((rot_re[m, j] == ph[j].real) & (rot_im[m, j] == ph[j].imag))[0]
                best.append(int(match[0]) if len(match) == 1 else -1)
        if min(best) < 0:
            print(f"{name}: a decision phasor of the model matches no single test phase")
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
    fails, _, main, _ = simulate(binary, name, 0, rx, phasors, suspects, rng, restart, tests)
    after = sum(1 for m in main if m >= restart)
    if after == 0:
        print(f"{name}: no beat compared after the restart")
        fails += 1
    print(f"{name}: restart at beat {restart} of {beats}, {after} beats compared after it, "
          f"mismatches {fails}")
    return fails


def main():
    os.makedirs(BUILD, exist_ok=True)
    if os.environ.get("CPR_BIN"):
        binaries = {32: os.environ["CPR_BIN"], 16: os.environ.get("CPR_BIN16")}
    else:
        binaries = build()
    if 32 not in binaries:
        print("FAIL cpr: the B=32 build is needed for every check")
        return 1
    rng = np.random.default_rng(SEED)
    fails = 0
    for mod in (0, 1, 2):
        fails += check_mod(binaries[32], mod, rng)
    for tests in (32, 16):
        if tests not in PHASES:
            print(f"directed_B{tests}: not run, CPR_PHASES={' '.join(map(str, PHASES))}")
            continue
        if binaries.get(tests) is None:
            print(f"directed_B{tests}: no testbench binary given")
            fails += 1
            continue
        fails += check_directed(binaries[tests], tests, rng)

    # restarts swept over the first quadrant crossings of the step plan
    for restart in range(28, 40):
        fails += check_restart(binaries[32], 32, rng, restart)
    for tests in PHASES:
        lat_dec, lat_main = latencies(tests)
        print(f"latency at P={SPC}, B={tests}: decisions {lat_dec}, main {lat_main} clocks")
    if fails:
        print("FAIL cpr")
        return 1
    print("PASS cpr")
    return 0


if __name__ == "__main__":
    sys.exit(main())
