#!/usr/bin/env python3
"""DMP reference model and test vectors, written from the DMP chapter."""
import argparse
import os

import numpy as np

GRID = {0: 128, 1: 57, 2: 28}
CORNER = {0: 128, 1: 171, 2: 196}
BITS = {0: 1, 1: 2, 2: 3}
LATENCY = 8
APPLY_INDEX = 32
MIN_COUNT = 64


def recip_rom(index):
    return (2 ** 21 // (257 + 2 * index) + 1) // 2


def log2_floor(value):
    return value.bit_length() - 1 if value > 0 else 0


def llr_dimension(y, mod):
    """Max-log metrics t_b by exhaustive search over the levels."""
    m, d = BITS[mod], GRID[mod]
    levels = [(2 * i - (2 ** m - 1)) * d for i in range(2 ** m)]
    labels = [i ^ (i >> 1) for i in range(2 ** m)]
    out = []
    for b in range(m):
        shift = m - 1 - b
        d0 = min((y - x) ** 2 for x, lab in zip(levels, labels) if not (lab >> shift) & 1)
        d1 = min((y - x) ** 2 for x, lab in zip(levels, labels) if (lab >> shift) & 1)
        assert (d1 - d0) % (2 * d) == 0
        out.append((d1 - d0) // (2 * d))
    return out


def round_sat(value):
    return max(-15, min(15, (value + (1 << 13)) >> 14))


def mean_from_sums(total, count):
    e_n = log2_floor(count)
    index = ((count << (15 - e_n)) >> 8) & 0x7F
    k = max(0, log2_floor(total) - 15) if total > 0 else 0
    mant = total >> k
    return min(65535, (mant * recip_rom(index)) >> (13 + e_n - k))


def scale_from_var(var, mod):
    e_v = log2_floor(var)
    index = ((var << (15 - e_v)) >> 8) & 0x7F
    return min(65535, (4 * GRID[mod] * recip_rom(index)) >> e_v)


class DmpModel:
    def __init__(self, spc, qam64=True):
        self.spc = spc
        self.qam64 = qam64
        self.clear()

    def clear(self):
        self.var = [1024, 1024]
        self.pow = [0, 0]
        self.scale = [0, 0]
        self.init = [True, True]
        self.acc = [[0, 0, 0], [0, 0, 0]]
        self.pending = None
        self.fidx = 63

    def beat(self, mod, force, start, data, erase, known, ref):
        """data: list of 2P (i, q); returns (tdata, tuser, mon, var, pow)."""
        spc = self.spc
        if mod == 3:
            mod = 0
        if mod == 2 and not self.qam64:
            mod = 1
        if start:
            self.fidx = 0
        elif self.fidx != 63:
            self.fidx += 1
        # close the measurement on the start beat, before its own symbols
        if start:
            new = []
            for p in range(2):
                err_sum, pow_sum, count = self.acc[p]
                update = count >= MIN_COUNT
                var = pw = scale = 0
                if update:
                    var = max(1, mean_from_sums(err_sum, count))
                    pw = mean_from_sums(pow_sum, count)
                    scale = scale_from_var(var, mod)
                new.append((update, var, pw, scale))
                self.acc[p] = [0, 0, 0]
            self.pending = new
        for idx in range(2 * spc):
            p = idx // spc
            if known[idx] and not erase[idx]:
                i, q = data[idx]
                ci = -CORNER[mod] if ref[2 * idx] else CORNER[mod]
                cq = -CORNER[mod] if ref[2 * idx + 1] else CORNER[mod]
                acc = self.acc[p]
                acc[0] = min(2 ** 32 - 1, acc[0] + (i - ci) ** 2 + (q - cq) ** 2)
                acc[1] = min(2 ** 32 - 1, acc[1] + i * i + q * q)
                acc[2] = min(2 ** 16 - 1, acc[2] + 1)
        mon = self.fidx == APPLY_INDEX
        if mon and self.pending is not None:
            for p in range(2):
                update, var, pw, scale = self.pending[p]
                if update:
                    self.var[p], self.pow[p], self.scale[p] = var, pw, scale
                    self.init[p] = False
            self.pending = None
        tdata = 0
        tuser = 1 if start else 0
        m = BITS[mod]
        for idx in range(2 * spc):
            p = idx // spc
            scale = 16 * GRID[mod] if self.init[p] else self.scale[p]
            erased = erase[idx] or force
            slots = [0] * 6
            if not erased:
                i, q = data[idx]
                ti = llr_dimension(i, mod)
                tq = llr_dimension(q, mod)
                for b in range(m):
                    slots[b] = round_sat(ti[b] * scale)
                    slots[m + b] = round_sat(tq[b] * scale)
            else:
                tuser |= 1 << (1 + idx)
            for s in range(6):
                tdata |= (slots[s] & 0x1F) << (idx * 30 + 5 * s)
        return tdata, tuser, mon, self.var[0] | (self.var[1] << 16), self.pow[0] | (self.pow[1] << 16)


def pack_data(data):
    word = 0
    for idx, (i, q) in enumerate(data):
        word |= ((i & 0x3FF) | ((q & 0x3FF) << 10)) << (20 * idx)
    return word


def bits(flags):
    word = 0
    for n, flag in enumerate(flags):
        word |= int(bool(flag)) << n
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--qam64", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    spc = args.spc
    rng = np.random.default_rng(args.seed)
    model = DmpModel(spc, args.qam64 != 0)
    stim = []
    expect = []
    checks = []

    def emit_idle(count, mod, restart_first=False):
        for n in range(count):
            acq = 1 if (restart_first and n == 0) else 0
            stim.append(f"0 {acq} 0 0 0 {mod} 0 0 0 0")
            if acq:
                model.clear()

    def emit_beat(mod, force, start, data, erase, known, ref):
        stim.append("0 0 1 %d %d %d %x %x %x %x" % (
            force, start, mod, pack_data(data), bits(erase), bits(known), bits(ref)))
        expect.append(model.beat(mod, force, start, data, erase, known, ref))

    def frame(mod, beats, noise, erase_rate=0.1, known_lanes=(0, 3), force_rate=0.05,
              known_erase=None, idle_rate=0.2, dropout=None, wild=False, extra_known=0.02):
        """One short frame: start beat, then beats with known symbols in fixed lanes."""
        shape = 1 if (mod == 2 and not args.qam64) else mod
        A = CORNER[shape]
        d = GRID[shape]
        m = BITS[shape]
        for b in range(beats):
            if rng.random() < idle_rate:
                emit_idle(int(rng.integers(1, 3)), mod)
            data, erase, known, ref = [], [], [], []
            for idx in range(2 * spc):
                lane = idx % spc
                is_known = lane in known_lanes
                if is_known:
                    ri, rq = rng.integers(0, 2, 2)
                    ci, cq = (-A if ri else A), (-A if rq else A)
                    ref += [int(ri), int(rq)]
                else:
                    ci = (2 * int(rng.integers(0, 2 ** m)) - (2 ** m - 1)) * d
                    cq = (2 * int(rng.integers(0, 2 ** m)) - (2 ** m - 1)) * d
                    ref += [int(rng.integers(0, 2)), int(rng.integers(0, 2))]
                if wild:
                    i, q = rng.integers(-512, 512, 2)
                else:
                    i = int(np.clip(np.rint(ci + noise * rng.standard_normal()), -512, 511))
                    q = int(np.clip(np.rint(cq + noise * rng.standard_normal()), -512, 511))
                er = rng.random() < erase_rate
                if dropout is not None and dropout[0] <= b < dropout[1]:
                    i, q = 0, 0
                    er = True
                if known_erase is not None and is_known and rng.random() < known_erase:
                    er = True
                data.append((int(i), int(q)))
                erase.append(er)
                known.append(is_known or (rng.random() < extra_known))
            force = int(rng.random() < force_rate)
            emit_beat(mod, force, int(b == 0), data, erase, known, ref)

    mods = [0, 1, 2]
    for mod in mods:
        # beats in flight would see the restart, so drain first
        emit_idle(12, mods[mod - 1] if mod else 0)
        emit_idle(4, mod, restart_first=True)
        emit_idle(40, mod)
        # LLRs before the first variance, random coordinates
        frame(mod, 40, 0, wild=True)
        # settle on a realistic variance, then random scales
        for noise in [25.0, 40.0, 12.0, 70.0, 4.0, 0.3, 150.0]:
            frame(mod, 80, noise)
            checks.append((len(expect), mod, noise))
        # wild coordinates, full range
        frame(mod, 80, 30.0, wild=True)
        frame(mod, 80, 30.0)
        # too few counted known symbols, previous values kept
        frame(mod, 80, 30.0, known_lanes=(1,), known_erase=0.5)
        sparse = [model.acc[p][2] for p in range(2)]
        frame(mod, 80, 30.0)
        mons = [e for e in expect if e[2]]
        if max(sparse) >= MIN_COUNT or mons[-1][3:] != mons[-2][3:]:
            raise SystemExit(f"model: sparse frame counted {sparse} or changed the monitors")
    # dropout: a 64QAM frame with 10 zeroed and erased beats, then a clean one
    emit_idle(12, 2)
    emit_idle(4, 2, restart_first=True)
    emit_idle(40, 2)
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    before = expect[-1][3] & 0xFFFF
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0, dropout=(30, 40))
    frame(2, 80, 15.0, erase_rate=0.0, force_rate=0.0, extra_known=0.0)
    after = expect[-1][3] & 0xFFFF
    # a reference check of the model against the float definition
    ratio = after / before
    print(f"dropout: noise_var before {before}, after {after}, ratio {ratio:.3f}")
    if not 0.8 < ratio < 1.25:
        raise SystemExit("model: dropout changed the variance")
    expected_var = 15.0 ** 2
    if not 0.85 * expected_var < after < 1.15 * expected_var:
        raise SystemExit(f"model: variance {after} far from {expected_var}")
    emit_idle(20, 2)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "dmp_stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "dmp_expect.txt"), "w") as handle:
        for tdata, tuser, mon, var, pw in expect:
            handle.write("%x %x %d %x %x\n" % (tdata, tuser, int(mon), var, pw))
    print(f"dmp vectors: {len(stim)} clocks, {len(expect)} beats, "
          f"{sum(1 for e in expect if e[2])} monitor updates")


if __name__ == "__main__":
    main()
