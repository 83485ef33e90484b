#!/usr/bin/env python3
"""FOE unit test: coarse estimates across +-Rs/8, fine loop updates, +-Rs/4
corrections and a restart, compared clock by clock with the reference model."""
import math
import os
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import refmodel  # noqa: E402

SPC = int(os.environ.get("SPC", "8"))
SEED = int(os.environ.get("SEED", "1"))
BUILD = os.path.join(os.environ.get("BUILD", "build"), "foe")
GRAD = min(SPC, 16)
BAUD = 38.4e9
OFFSETS = [-4.8e9, -3.1e9, -1.2e9, 0.45e9, 2.0e9, 3.9e9, 4.8e9]
TOL_HZ = 30e6
LEN = 10
SNR_DB = 12.0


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


def build():
    obj = os.path.join(BUILD, "obj")
    rtl = ["rtl/dvk_foe.v"] + sorted(
        os.path.join("rtl", f) for f in os.listdir("rtl") if f.startswith("dvk_foe_"))
    rtl += ["rtl/dvk_rnd_sat.v", "rtl/dvk_sat.v"]
    cmd = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-Irtl", f"+define+TB_SPC={SPC}", *os.environ.get("COV_VFLAGS", "").split(), *X_FLAGS,
           "--top-module", "tb_foe",
           "-Mdir", obj, "-o", "tb_foe", "-j", "0",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    cmd += rtl + ["dv/sva/dvk_foe_sva.sv", "dv/unit/foe/tb_foe.sv"]
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL)
    return os.path.join(obj, "tb_foe")


def signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def model_rows(rows):
    """Outputs of every clock from the C++ model: (beat, suspect, symbols, phasors) or None, fo_est, fo_done."""
    lines = []
    for r in rows:
        symbols = r["symbols"] or [(0, 0)] * (2 * SPC)
        lines.append(f"{r['restart']} {r['valid']} {r['beat']} {r['suspect']} {r['seq']} {r['len']} {r['res_valid']} "
                     f"{signed(r['res'], 16)} {r['fcorr']} {r['sign']} " + " ".join(f"{i} {q}" for i, q in symbols))
    result = []
    for f in refmodel.run("foe", SPC, 0, lines, ["restart", "full"], BUILD):
        valid, fo_est, fo_done = int(f[0]), int(f[1]), int(f[2])
        out = None
        if valid:
            p, b = f.index("p"), f.index("b")
            sym = [int(v) for v in f[3:p]]
            ph = [int(v) for v in f[p + 1:b]]
            out = (int(f[b + 1]), int(f[b + 2]), [(sym[2 * k], sym[2 * k + 1]) for k in range(2 * SPC)],
                   [(ph[2 * k], ph[2 * k + 1]) for k in range(GRAD)])
        result.append((out, fo_est, fo_done))
    return result


def hexword(values, width):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (k * width)
    return f"{word:x}"


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.phase = 0.0
        self.freq = 0.0
        self.beat = 0
        self.sigma = math.sqrt(2 * 128 ** 2 / (2 * 10 ** (SNR_DB / 10)))

    def row(self, rst=0, restart=0, seq=0, valid=None, res=None, fcorr=None):
        if valid is None:
            valid = self.rng.random() < 0.85 and not rst
        symbols = []
        suspect = 0
        if valid:
            k = np.arange(SPC)
            ph = self.phase + 2 * math.pi * self.freq * k
            self.phase += 2 * math.pi * self.freq * SPC
            for _ in range(2):
                tx = 128 * (self.rng.choice([-1, 1], SPC) + 1j * self.rng.choice([-1, 1], SPC))
                y = tx * np.exp(1j * ph)
                y += self.rng.normal(0, self.sigma, SPC) + 1j * self.rng.normal(0, self.sigma, SPC)
                for v in y:
                    symbols.append((int(np.clip(round(v.real), -512, 511)),
                                    int(np.clip(round(v.imag), -512, 511))))
            suspect = int(self.rng.random() < 0.03)
        if restart or rst:
            self.beat = 0
        beat = self.beat % (8192 // SPC)
        if valid:
            self.beat += 1
        res_valid, res_val = (1, res) if res is not None else (0, 0)
        fc, sign = (1, fcorr) if fcorr is not None else (0, 0)
        self.rows.append(dict(rst=rst, restart=restart, seq=seq, len=LEN, valid=int(valid),
                              suspect=suspect, beat=beat, symbols=symbols, res_valid=res_valid,
                              res=res_val & 0xFFFF, fcorr=fc, sign=sign))

    def write(self, path):
        with open(path, "w") as handle:
            for r in self.rows:
                data = [((q & 0x3FF) << 10) | (i & 0x3FF) for i, q in r["symbols"]] or [0]
                handle.write(f"{r['rst']} {r['restart']} {r['seq']:x} {r['len']:x} {r['valid']} "
                             f"{r['suspect']} {r['beat']:x} {hexword(data, 20)} {r['res_valid']} "
                             f"{r['res']:x} {r['fcorr']} {r['sign']}\n")


def scenario(rng):
    st = Stimulus(rng)
    marks = []
    for _ in range(4):
        st.row(rst=1, valid=False)
    st.row(valid=False)
    for f_hz in OFFSETS:
        st.freq = f_hz / BAUD
        for _ in range(20):
            st.row(seq=4)
        for _ in range(1400):
            st.row(seq=5)
        marks.append(("coarse", f_hz, len(st.rows) - 1))
        st.row(seq=4)
    # fine loop from EQ_RDE on, with a residual word now and then
    st.freq = OFFSETS[-2] / BAUD
    for _ in range(1400):
        st.row(seq=5)
    for n in range(300):
        res = int(rng.integers(-3000, 3000)) if n % 3 == 0 else None
        st.row(seq=6, res=res)
    # the trend's cut-off at |d| = 2^13 and the 16-bit wrap of d
    for res in (0, 8192, 0, 8193, 0, -8192, 0, -8193, 32000, -32000):
        st.row(seq=6, res=res)
        st.row(seq=6)
    # a state change between two words, so the next word has no trend
    st.row(seq=5)
    st.row(seq=6, res=2000)
    # corrections, one colliding with a residual word
    marks.append(("before_corr", 0, len(st.rows) - 1))
    st.row(seq=7, fcorr=0)
    st.row(seq=7)
    marks.append(("after_plus", 0, len(st.rows) - 1))
    st.row(seq=7, fcorr=1, res=1234)
    st.row(seq=7, fcorr=1)
    st.row(seq=7)
    marks.append(("after_minus", 0, len(st.rows) - 1))
    for _ in range(50):
        st.row(seq=9, res=int(rng.integers(-500, 500)))
    # restart in mid-traffic, then a fresh estimate
    st.row(seq=9, restart=1)
    for _ in range(20):
        st.row(seq=4)
    for _ in range(1400):
        st.row(seq=5)
    marks.append(("coarse", OFFSETS[-2], len(st.rows) - 1))
    for _ in range(20):
        st.row(seq=9)
    return st, marks


def main():
    os.makedirs(BUILD, exist_ok=True)
    binary = os.environ.get("FOE_BIN") or build()
    rng = np.random.default_rng(SEED)
    st, marks = scenario(rng)
    stim = os.path.join(BUILD, "stim.txt")
    resp = os.path.join(BUILD, "resp.txt")
    st.write(stim)
    subprocess.run([binary, f"+in={stim}", f"+out={resp}", f"+max_cycles={len(st.rows) + 10}", *RAND_ARGS,
                    *coverage_file("foe")],
                   check=True, stdout=subprocess.DEVNULL)
    expected = model_rows(st.rows)
    with open(resp) as handle:
        got = [line.split() for line in handle]
    fails = 0
    est = {}
    for c, r in enumerate(st.rows):
        out, fo_est, fo_done = expected[c]
        g = got[c]
        g_est = signed(int(g[6], 16), 20)
        est[c] = (g_est, fo_est, int(g[7]))
        if c < POWER_UP:
            continue
        ok = int(g[1]) == (out is not None) and g_est == fo_est and int(g[7]) == fo_done
        if ok and out is not None:
            word = int(g[4], 16)
            data = []
            for k in range(2 * SPC):
                v = (word >> (20 * k)) & 0xFFFFF
                data.append((signed(v, 10), signed(v >> 10, 10)))
            pw = int(g[5], 16)
            ph = [(signed(pw >> (24 * k), 12), signed(pw >> (24 * k + 12), 12)) for k in range(GRAD)]
            ok = (int(g[2], 16) == out[0] and int(g[3]) == out[1] and data == out[2] and ph == out[3])
        if not ok:
            if fails < 5:
                print(f"clock {c}: mismatch, rtl {g[1:4]} est {g_est}/{fo_est} done {g[7]}/{fo_done}")
            fails += 1
    print(f"clock-by-clock comparison over {len(st.rows)} clocks: {fails} mismatches")

    worst = 0.0
    for kind, f_hz, c in marks:
        g_est, _, done = est[c]
        if kind == "coarse":
            true_word = f_hz / BAUD * 2 ** 20
            err = g_est - true_word
            if abs(f_hz) >= 4.8e9 - 1:
                err = (err + 2 ** 17) % 2 ** 18 - 2 ** 17
            err_hz = err / 2 ** 20 * BAUD
            worst = max(worst, abs(err_hz))
            status = "ok" if abs(err_hz) <= TOL_HZ and done else "FAIL"
            if status != "ok":
                fails += 1
            print(f"coarse {f_hz / 1e9:+.2f} GHz: F {g_est} ({g_est / 2 ** 20 * BAUD / 1e9:+.4f} GHz), "
                  f"error {err_hz / 1e6:+.2f} MHz, done {done}: {status}")
    before = est[[m for m in marks if m[0] == "before_corr"][0][2]][0]
    plus = est[[m for m in marks if m[0] == "after_plus"][0][2]][0]
    minus = est[[m for m in marks if m[0] == "after_minus"][0][2]][0]
    d_plus = (plus - before) % 2 ** 20
    d_minus = (minus - plus) % 2 ** 20
    if d_plus != 2 ** 18 or d_minus != (2 ** 20 - 2 ** 19):
        print(f"correction steps {d_plus} and {d_minus} wrong")
        fails += 1
    print(f"corrections: +Rs/4 step {d_plus}, two -Rs/4 steps {d_minus - 2 ** 20}")
    print(f"worst coarse error {worst / 1e6:.2f} MHz, tolerance {TOL_HZ / 1e6:.0f} MHz")
    if fails:
        print("FAIL foe")
        return 1
    print("PASS foe")
    return 0


if __name__ == "__main__":
    sys.exit(main())
