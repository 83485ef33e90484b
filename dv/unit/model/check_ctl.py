#!/usr/bin/env python3
"""CTL model against the interface and control chapters: registers, APB, sequencer, SNR."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

NFFT = 128
FLAGS = ["los", "fe_settled", "cd_done", "cd_fail", "tim_lock", "tim_loss", "eq_conv", "fo_done", "frm_sync",
         "frm_loss", "frm_degen", "frm_slip", "gb_overflow"]
REG = {"BUILD": 0x000, "STATUS": 0x004, "ACQ_CTRL": 0x008, "INT_STATUS": 0x00C, "INT_ENABLE": 0x010,
       "MODE": 0x020, "CD_CTRL": 0x024, "CD_SPAN": 0x028, "SKEW": 0x02C, "LOS_LEVEL": 0x030, "TONE_THR": 0x034,
       "FOE_LEN": 0x038, "PA_LEN": 0x03C, "RDE_DWELL": 0x040, "DD_DWELL": 0x044, "TIMEOUT_SIGNAL": 0x084,
       "TIMEOUT_CD_SCAN": 0x088, "TIMEOUT_TIMING": 0x08C, "TIMEOUT_EQ_CMA": 0x090, "TIMEOUT_FO_COARSE": 0x094,
       "TIMEOUT_EQ_RDE": 0x098, "TIMEOUT_FRAME": 0x09C, "TIMEOUT_EQ_DD": 0x0A0, "SNR_EST": 0x100, "FO_EST": 0x104,
       "CD_EST": 0x108, "SLIP_CNT": 0x110, "RETRY_CNT": 0x114, "CLIP_CNT_XI": 0x120, "SNAP_CTRL": 0x200, "SNAP_ADDR": 0x204, "SNAP_DATA": 0x208}
START, STOP, COMMIT, LATCH = 1, 2, 4, 8


class Bench:
    def __init__(self):
        self.lines = []
        self.flags = set()
        self.pulses = set()
        self.mon = (0, 0, 0)
        self.rst = 1
        # the MUP's decision-quality measure, valid and good unless a case sets it
        self.dq = (1, 0)

    def clock(self, psel=0, penable=0, pwrite=0, addr=0, data=0):
        mask = sum(1 << FLAGS.index(f) for f in self.flags | self.pulses)
        valid, sig, noise = self.mon
        self.lines.append(f"{self.rst} {psel} {penable} {pwrite} {addr} {data} {mask} 0 0 {valid} {sig} {noise} 0 0 0 0 "
                          f"{self.dq[0]} {self.dq[1]}")
        self.pulses = set()
        self.mon = (0, 0, 0)
        return len(self.lines) - 1

    def idle(self, count=1):
        for _ in range(count):
            self.clock()

    def access(self, addr, write, data=0):
        """Setup and two access clocks; returns the action clock and the completion clock."""
        self.clock(1, 0, write, addr, data)
        action = self.clock(1, 1, write, addr, data)
        done = self.clock(1, 1, write, addr, data)
        return action, done

    def write(self, name, data):
        return self.access(REG[name] if isinstance(name, str) else name, 1, data)

    def read(self, name):
        return self.access(REG[name] if isinstance(name, str) else name, 0)[1]

    def reset(self):
        self.rst = 0
        self.idle(2)
        self.rst = 1
        self.idle(3)


def snr_word(sig, noise, mod):
    """SNR word of the control chapter (Monitors, SNR) with the amplitude fitted from the two words."""
    if sig <= noise:
        return 0x8000
    corner = (128, 171, 196)[mod] ** 2
    fit = sig - noise + corner
    top = fit * fit
    rest = max(1, 4 * corner * sig - top)

    def log2_word(w):
        e = w.bit_length() - 1
        i = (w >> (e - 6) if e >= 6 else w << (6 - e)) & 63
        return 256 * e + math.floor(256 * math.log2(1 + i / 64) + 0.5)

    word = (log2_word(top) - log2_word(rest)) * 12330 + 2048 + 4096 * (0, -653, -942)[mod]
    return (word // 4096) & 0xFFFF


def field(out, clock, index):
    return int(out[clock][index])


def main():
    checker = Checker("model_ctl")
    scale = 64 // SPC
    bench = Bench()
    bench.reset()

    # reset values
    reads = {name: bench.read(name) for name in REG if name not in ("ACQ_CTRL", "SNAP_DATA")}
    tone_thr = NFFT if int(math.log2(NFFT)) % 2 else NFFT // 2
    expect = {"BUILD": SPC | NFFT << 8 | 1 << 24 | 1 << 25 | 1 << 26 | 1 << 27, "LOS_LEVEL": 64, "TONE_THR": tone_thr, "FOE_LEN": min(10, 13 - int(math.log2(SPC))),
              "PA_LEN": 8, "RDE_DWELL": 256 * scale, "DD_DWELL": 256 * scale, "TIMEOUT_SIGNAL": 256 * scale,
              "TIMEOUT_CD_SCAN": 6000 * scale, "TIMEOUT_TIMING": 1024 * scale, "TIMEOUT_EQ_CMA": 4096 * scale,
              "TIMEOUT_FO_COARSE": max(512 * scale, 2048), "TIMEOUT_EQ_RDE": 1024 * scale, "TIMEOUT_FRAME": 768 * scale,
              "TIMEOUT_EQ_DD": 1024 * scale}

    # errors that change nothing
    bad = {}
    bad["unmapped"] = bench.access(0x014, 0)[1]
    bad["unaligned"] = bench.access(0x022, 1, 1)[1]
    bad["write BUILD"] = bench.write("BUILD", 5)[1]
    bad["MODE 3"] = bench.write("MODE", 3)[1]
    bad["CD_CTRL 3"] = bench.write("CD_CTRL", 3)[1]
    bad["SKEW 9"] = bench.write("SKEW", 9 << 8)[1]
    bad["start and stop"] = bench.write("ACQ_CTRL", START | STOP)[1]
    bad["SNAP_CTRL source 3"] = bench.write("SNAP_CTRL", 3)[1]
    bad["write SLIP_CNT"] = bench.write("SLIP_CNT", 1)[1]
    mode_after = bench.read("MODE")
    state_after = bench.read("STATUS")

    # shadow and commit
    bench.write("LOS_LEVEL", 100)
    before_commit = bench.clock()
    commit_action, _ = bench.write("ACQ_CTRL", COMMIT)
    bench.write("MODE", 1)
    bench.write("ACQ_CTRL", COMMIT)
    mode_after_commit = bench.clock()

    # customer order with every flag high: QPSK, manual dispersion
    bench.write("MODE", 0)
    bench.write("DD_DWELL", 10)
    bench.flags = {"fe_settled", "tim_lock", "eq_conv", "fo_done", "frm_sync"}
    bench.idle(2)
    start_action, _ = bench.write("ACQ_CTRL", START)
    bench.idle(60)
    locked_status = bench.read("STATUS")

    # timeout of SIGNAL, retry count and interrupt
    bench.flags = set()
    bench.write("TIMEOUT_SIGNAL", 20)
    bench.write("INT_ENABLE", 1 << 5)
    timeout_start, _ = bench.write("ACQ_CTRL", START)
    bench.idle(70)
    retry_read = bench.read("RETRY_CNT")
    retry_again = bench.read("RETRY_CNT")
    int_read = bench.read("INT_STATUS")

    # an event beats its own clear
    bench.write("ACQ_CTRL", STOP)
    bench.write("INT_STATUS", 0x3FF)
    bench.write("INT_ENABLE", 1 << 3)
    bench.clock(1, 0, 1, REG["INT_STATUS"], 1 << 3)
    bench.pulses = {"gb_overflow"}
    bench.clock(1, 1, 1, REG["INT_STATUS"], 1 << 3)
    bench.clock(1, 1, 1, REG["INT_STATUS"], 1 << 3)
    bench.idle(2)
    irq_after_clear = bench.clock()
    bench.write("INT_STATUS", 1 << 3)
    bench.idle(2)
    irq_cleared = bench.clock()

    # slip counter read at the edge of an increment
    for _ in range(5):
        bench.pulses = {"frm_slip"}
        bench.clock()
        bench.idle(1)
    bench.clock(1, 0, 0, REG["SLIP_CNT"])
    bench.pulses = {"frm_slip"}
    bench.clock(1, 1, 0, REG["SLIP_CNT"])
    slip_read = bench.clock(1, 1, 0, REG["SLIP_CNT"])
    bench.idle(3)
    slip_left = bench.read("SLIP_CNT")

    # SNR examples and latch timing, then random pairs against 10 log10 of the fitted corner power ratio
    bench.mon = (1, 13471 | 64 << 16, 364 | 64 << 16)
    report = bench.clock()
    bench.idle(6)
    bench.clock(1, 0, 1, REG["ACQ_CTRL"], LATCH)
    early = bench.clock(1, 1, 1, REG["ACQ_CTRL"], LATCH)
    bench.clock(1, 1, 1, REG["ACQ_CTRL"], LATCH)
    snr_early = bench.read("SNR_EST")
    bench.write("ACQ_CTRL", LATCH)
    snr_read = bench.read("SNR_EST")
    rng = np.random.default_rng(80)
    pairs = []
    for _ in range(60):
        sig, noise = int(rng.integers(1, 65536)), int(rng.integers(1, 65536))
        bench.mon = (1, sig | sig << 16, noise | noise << 16)
        bench.idle(8)
        bench.write("ACQ_CTRL", LATCH)
        pairs.append((sig, noise, bench.read("SNR_EST")))
    bench.mon = (1, 300 | 0 << 16, 0 | 0 << 16)
    bench.idle(8)
    bench.write("ACQ_CTRL", LATCH)
    snr_zero_noise = bench.read("SNR_EST")

    # 16QAM needs the modulation in the active set
    bench.write("MODE", 1)
    bench.write("ACQ_CTRL", START)
    bench.mon = (1, 26646 | 26646 << 16, 329 | 329 << 16)
    bench.idle(8)
    bench.write("ACQ_CTRL", LATCH)
    snr_16qam = bench.read("SNR_EST")
    bench.write("ACQ_CTRL", STOP)

    # first access after reset completes at R4
    bench.rst = 0
    bench.idle(2)
    bench.rst = 1
    bench.idle(2)
    bench.clock(1, 0, 0, REG["BUILD"])
    first_action = bench.clock(1, 1, 0, REG["BUILD"])
    first_done = bench.clock(1, 1, 0, REG["BUILD"])
    bench.idle(2)

    out = run_unit("ctl", 0, bench.lines, "ctl", extra=[f"nfft={NFFT}"])

    wrong = [n for n, c in reads.items() if field(out, c, 0) != expect.get(n, 0) or field(out, c, 1) != 1
             or field(out, c, 2) != 0]
    checker.check("ctl reset values", not wrong, f"registers read after reset, wrong: {wrong}")
    bad_missed = [n for n, c in bad.items() if field(out, c, 2) != 1 or field(out, c, 0) != 0]
    checker.check("ctl pslverr", not bad_missed, f"{len(bad)} error cases, missed: {bad_missed}")
    checker.check("ctl errors change nothing", field(out, mode_after, 0) == 0 and field(out, state_after, 0) == 0,
                  f"MODE {field(out, mode_after, 0)}, STATUS {field(out, state_after, 0)} after the errors")

    los_level = [field(out, c, 12) for c in (before_commit, commit_action, commit_action + 1)]
    checker.check("ctl commit", los_level == [64, 64, 100] and field(out, mode_after_commit, 8) == 0,
                  f"cfg_los_level around COMMIT {los_level}, cfg_mod after COMMIT {field(out, mode_after_commit, 8)}")

    states = [field(out, c, 4) for c in range(len(out))]
    a = start_action
    dwell = max(10 + 2, 5)
    marks = {1: a + 1, 3: a + 6, 4: a + 11, 5: a + 16, 7: a + 21, 8: a + 26, 9: a + 26 + dwell}
    got_marks = {s: next((c for c in range(a + 1, len(states)) if states[c] == s), None) for s in marks}
    checker.check("ctl sequencer example", got_marks == marks,
                  f"first clock per state {got_marks}, expected {marks} after ACQ_START at clock {a}")
    checker.check("ctl acq_restart", [field(out, c, 6) for c in (a, a + 1, a + 2)] == [0, 1, 0],
                  "one-clock acq_restart after the action edge")
    checker.check("ctl locked", field(out, locked_status, 0) & 1 == 1 and field(out, locked_status, 5) == 0,
                  f"STATUS {field(out, locked_status, 0):#x}, force_erase {field(out, locked_status, 5)}")

    # SIGNAL with no flags times out every TIMEOUT + 2 clocks, at the edges ending clocks t + 22k
    t = timeout_start
    expected = (retry_read - 2 - t) // 22
    stayed = all(states[c] == 1 for c in range(t + 1, retry_read - 1))
    retries = field(out, retry_read, 0)
    checker.check("ctl timeout", stayed and retries == expected and field(out, retry_again, 0) == 0,
                  f"RETRY_CNT read {retries} of {expected} (TIMEOUT_SIGNAL 20), then {field(out, retry_again, 0)}")
    checker.check("ctl timeout interrupt", field(out, int_read, 0) & (1 << 5) and field(out, int_read - 3, 3) == 1,
                  f"INT_STATUS {field(out, int_read, 0):#x}, irq {field(out, int_read - 3, 3)}")
    checker.check("ctl event beats clear", field(out, irq_after_clear, 3) == 1 and field(out, irq_cleared, 3) == 0,
                  f"irq {field(out, irq_after_clear, 3)} after a clear at the event edge, "
                  f"{field(out, irq_cleared, 3)} after a later clear")
    checker.check("ctl read counter", field(out, slip_read, 0) == 5 and field(out, slip_left, 0) == 1,
                  f"SLIP_CNT read {field(out, slip_read, 0)} of 5, then {field(out, slip_left, 0)} of 1")

    # the control chapter's words: QPSK at 0.9 of its size with a noise of 200, 16QAM at 0.95 with 256
    x_snr = field(out, snr_read, 0) & 0xFFFF
    y_snr = field(out, snr_read, 0) >> 16
    x_expect = snr_word(13471, 364, 0)
    checker.check("ctl snr example", x_snr == x_expect and y_snr == 0x8000 and field(out, snr_early, 0) == 0
                  and early - report == 8 and abs(x_expect / 256 - 10 * math.log10(0.81 * 128 ** 2 / 200)) < 0.1,
                  f"SNR_EST X {x_snr} for 13471/364 (expected {x_expect}), Y {y_snr:#x} for 64/64, latch at E+8 gave "
                  f"{field(out, snr_early, 0)}")
    zero = field(out, snr_zero_noise, 0)
    checker.check("ctl snr zero noise", zero & 0xFFFF == snr_word(300, 0, 0) and zero >> 16 == 0x8000,
                  f"SNR_EST {zero:#x} for 300/0 and 0/0, expected {snr_word(300, 0, 0)}")
    word16 = field(out, snr_16qam, 0)
    checker.check("ctl snr 16qam", word16 == (4492 | 4492 << 16), f"SNR_EST {word16:#x} for 26646/329, expected 4492 each")
    worst = 0.0
    floors = 0
    for sig, noise, clock in pairs:
        word = field(out, clock, 0) & 0xFFFF
        if sig <= noise:
            floors += word != 0x8000
            continue
        word = word - 65536 if word >= 32768 else word
        fit = sig - noise + 128 ** 2
        rest = 4 * 128 ** 2 * sig - fit ** 2
        if rest < 1:
            floors += word != snr_word(sig, noise, 0)
            continue
        worst = max(worst, abs(word / 256 - 10 * math.log10(fit ** 2 / rest)))
    bound = 2 * 10 * math.log10(1 + 1 / 64) + 2 / 256
    checker.check("ctl snr float", worst <= bound and floors == 0,
                  f"worst {worst:.3f} dB from 10 log10, bound {bound:.3f} dB, {floors} floor words wrong")

    checker.check("ctl first access", field(out, first_action, 1) == 0 and field(out, first_done, 1) == 1
                  and field(out, first_done, 0) == expect["BUILD"],
                  f"PREADY at R3 {field(out, first_action, 1)}, at R4 {field(out, first_done, 1)}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
