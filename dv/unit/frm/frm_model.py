#!/usr/bin/env python3
"""FRM reference model and test vectors, written from the FRM chapter."""
import argparse
import os

import numpy as np

SF = 8192
A16 = 171
D16 = 57
DIFF_THRESHOLD = 48
ROT_THRESHOLD = 33
LATENCY = 11
STATUS_DELAY = 9
SEARCH, VERIFY, SYNC = 0, 1, 2
ST_FRAME = 7
ST_CMA = 4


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


def quadrant(i, q):
    si = (np.asarray(i) < 0).astype(np.int64)
    sq = (np.asarray(q) < 0).astype(np.int64)
    return sq * 2 + (si ^ sq)


def seq_quadrants(bits):
    bi, bq = bits[0::2], bits[1::2]
    return quadrant(np.where(bi == 1, 1, -1), np.where(bq == 1, 1, -1))


WORD_QUAD = np.array([
    seq_quadrants(TRAIN[0]),
    3 - seq_quadrants(TRAIN[0]),
    seq_quadrants(TRAIN[1]),
    3 - seq_quadrants(TRAIN[1]),
])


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


def neg(value):
    return 511 if value == -512 else -value


class FrmModel:
    def __init__(self, spc):
        self.spc = spc
        self.bpf = SF // spc
        self.max_apart = (8 + spc - 1) // spc
        self.hist_beats = (63 + spc - 1) // spc
        self.reset()

    def reset(self):
        self.state = [SEARCH, SEARCH]
        self.offset = [0, 0]
        self.hyp = [0, 0]
        self.rot = [0, 0]
        self.miss = [0, 0]
        self.expect = [0, 0]
        self.hold = 0
        self.quads = [[], []]
        self.beats = []
        self.count = 0

    def derived(self):
        active = [s != SEARCH for s in self.state]
        word = [h >> 1 for h in self.hyp]
        conj = [h & 1 for h in self.hyp]
        swap = word[0] if active[0] else int(active[1] and not word[1])
        diff = (self.offset[0] - self.offset[1]) % SF
        near = diff <= 8 or diff >= SF - 8
        sync = (self.state[0] == SYNC and self.state[1] == SYNC and word[0] != word[1] and near)
        degen = active[0] and active[1] and word[0] == word[1]
        tb_sync = [int(self.state[p] == SYNC and word[p] == (p ^ swap)) for p in range(2)]
        return dict(sync=int(sync), degen=int(degen), swap=int(swap), conj=conj, tb_sync=tb_sync,
                    offset=list(self.offset))

    def correlate(self, p):
        """First hit and first ramp of CPR output p on the newest beat."""
        spc = self.spc
        if self.count - 1 < self.hist_beats:
            return None, None
        q = np.array(self.quads[p][-(63 + spc):])
        windows = np.lib.stride_tricks.sliding_window_view(q, 64)
        err = (windows[:, None, :] - WORD_QUAD[None, :, :]) % 4
        step = (err[:, :, 1:] - err[:, :, :-1]) % 4
        c0 = np.sum(step == 0, axis=2)
        c1 = np.sum(step == 1, axis=2)
        c3 = np.sum(step == 3, axis=2)
        bit0 = np.sum(err & 1, axis=2)
        bit1 = np.sum(err >> 1, axis=2)
        hit = None
        ramp = None
        hits = np.nonzero(c0 >= DIFF_THRESHOLD)
        if len(hits[0]):
            lane, h = hits[0][0], hits[1][0]
            rot = int(bit0[lane, h] >= ROT_THRESHOLD) | (int(bit1[lane, h] >= ROT_THRESHOLD) << 1)
            hit = (int(lane), int(h), rot)
        ramp_lanes = np.nonzero((c1 >= DIFF_THRESHOLD) | (c3 >= DIFF_THRESHOLD))
        if len(ramp_lanes[0]):
            lane, h = ramp_lanes[0][0], ramp_lanes[1][0]
            ramp = int(c1[lane, h] < DIFF_THRESHOLD)
        return hit, ramp

    def beat(self, seq_state, beat_no, data, suspect, mode):
        """data: array (2, P, 2) of CPR symbols. Returns (output, status, events)."""
        spc = self.spc
        frame_on = seq_state in (7, 8, 9)
        self.beats.append((data, suspect, mode))
        self.count += 1
        for p in range(2):
            self.quads[p].extend(quadrant(data[p, :, 0], data[p, :, 1]).tolist())

        out = self.output(beat_no)
        results = [self.correlate(p) for p in range(2)]
        before = self.derived()
        lost = [False, False]
        request = None
        if not frame_on:
            self.state = [SEARCH, SEARCH]
            self.offset = [0, 0]
            self.hyp = [0, 0]
            self.rot = [0, 0]
            self.miss = [0, 0]
            self.expect = [0, 0]
            self.hold = 0
        else:
            for p in range(2):
                hit = results[p][0]
                at_expect = beat_no == self.expect[p]
                hit_offset = None
                if hit is not None:
                    hit_offset = (beat_no * spc + hit[0] - 63) % SF
                match = hit is not None and hit_offset == self.offset[p] and hit[1] == self.hyp[p]
                if self.state[p] == SEARCH:
                    if hit is not None:
                        self.state[p] = VERIFY
                        self.offset[p], self.hyp[p], self.rot[p] = hit_offset, hit[1], hit[2]
                        self.expect[p] = beat_no
                elif self.state[p] == VERIFY:
                    if match:
                        self.state[p] = SYNC
                        self.rot[p] = hit[2]
                        self.miss[p] = 0
                    elif hit is not None:
                        self.offset[p], self.hyp[p], self.rot[p] = hit_offset, hit[1], hit[2]
                        self.expect[p] = beat_no
                    elif at_expect:
                        self.state[p] = SEARCH
                else:
                    if at_expect:
                        if match:
                            self.rot[p] = hit[2]
                            self.miss[p] = 0
                        elif self.miss[p] == 2:
                            self.state[p] = SEARCH
                            self.miss[p] = 0
                            lost[p] = True
                        else:
                            self.miss[p] += 1
            if self.hold:
                self.hold -= 1
            elif results[0][1] is not None or results[1][1] is not None:
                self.hold = SF // spc
                request = results[0][1] if results[0][1] is not None else results[1][1]
        status = self.derived()
        status["loss"] = int(before["sync"] and any(lost))
        status["fcorr"] = request
        return out, status

    def output(self, beat_no):
        """Output beat for the newest input beat, with the state before its own update."""
        spc = self.spc
        cfg = self.derived()
        n = len(self.beats) - 1
        if cfg["sync"]:
            frame_beat = [self.offset[p] // spc for p in range(2)]
            shift = [self.offset[p] % spc for p in range(2)]
            apart = (frame_beat[1] - frame_beat[0]) % self.bpf
            if apart <= self.max_apart:
                newer = [apart, 0]
                late = frame_beat[1]
            else:
                newer = [0, (frame_beat[0] - frame_beat[1]) % self.bpf]
                late = frame_beat[0]
            swap, rot, conj = cfg["swap"], list(self.rot), cfg["conj"]
        else:
            newer, shift, late, swap, rot, conj = [0, 0], [0, 0], 0, 0, [0, 0], [0, 0]
        m = (beat_no - late - 1) % self.bpf
        sym = np.zeros((2, spc, 2), dtype=np.int64)
        blind = np.zeros((2, spc), dtype=bool)
        defined = np.zeros((2, spc), dtype=bool)
        erase = np.zeros((2, spc), dtype=np.int64)
        known = np.zeros((2, spc), dtype=np.int64)
        ref = np.zeros((2, spc, 2), dtype=np.int64)
        for o in range(2):
            src = o ^ swap
            for j in range(spc):
                index = j + shift[src]
                src_beat = n - newer[src] - (1 if index < spc else 0)
                lane = index % spc
                if src_beat < 0:
                    erase[o, j] = 1
                    continue
                data, suspect, mode = self.beats[src_beat]
                i, q = int(data[src, lane, 0]), int(data[src, lane, 1])
                turn = rot[src] if mode == 0 else 0
                blind[o, j] = mode == 0
                for _ in range(turn):
                    i, q = q, neg(i)
                if conj[src]:
                    q = neg(q)
                sym[o, j] = (i, q)
                defined[o, j] = True
                erase[o, j] = int((not cfg["sync"]) or suspect)
                pos = m * spc + j
                if cfg["sync"] and (pos < 64 or pos % 32 == 0):
                    known[o, j] = 1
                    if pos < 64:
                        bits = TRAIN[o][2 * pos:2 * pos + 2]
                    else:
                        index_p = pos // 32 - 2
                        bits = PILOT[o][2 * index_p:2 * index_p + 2]
                    ref[o, j] = 1 - bits
        start = int(cfg["sync"] and m == 0)
        return dict(sym=sym, blind=blind, defined=defined, erase=erase, known=known, ref=ref, start=start, m=m)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spc", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    spc = args.spc
    bpf = SF // spc
    rng = np.random.default_rng(args.seed)
    model = FrmModel(spc)
    stim, outs, stats = [], [], []
    summary = dict(sync_beats=0, unerased_checked=0, fcorr=[], loss=0, degen=0, scenarios=0)

    def idle(count, rst=0, seq=ST_FRAME):
        for _ in range(count):
            stim.append(f"{rst} 0 {seq} 0 0 0 0 0")

    def scenario(name, swap, conj, rot, offsets, ramp=0, superframes=2.5, suspect_rate=0.02,
                 pilot_rate=0.1, degenerate=False, kill_training_from=None, flips=0, noise=6.0):
        """Run one acquisition from reset; offsets are the CPR output frame offsets."""
        idle(16)
        idle(4, rst=1)
        idle(4)
        model.reset()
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
            out, status = model.beat(ST_FRAME, beat_no, data, suspect, mode)
            outs.append(out)
            stats.append(status)
            if status["fcorr"] is not None:
                summary["fcorr"].append((name, status["fcorr"]))
            summary["loss"] += status["loss"]
            summary["degen"] += status["degen"]
            if status["sync"]:
                summary["sync_beats"] += 1
            # the aligned output must be the transmitted frame itself
            if ramp == 0 and not degenerate and kill_training_from is None and not flips:
                for o in range(2):
                    for j in range(spc):
                        if out["erase"][o, j] or not out["blind"][o, j]:
                            continue
                        pos = out["m"] * spc + j
                        si, sq = out["sym"][o, j]
                        ti, tq = tx[o][0][pos], tx[o][1][pos]
                        if abs(si - ti) > 6 * noise or abs(sq - tq) > 6 * noise:
                            raise SystemExit(f"{name}: output symbol {pos} of pol {o} is not the transmitted one")
                        summary["unerased_checked"] += 1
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
                    if out["defined"][o, j]:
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
    print(f"frm vectors: {len(stim)} clocks, {len(outs)} beats, {summary['scenarios']} scenarios, "
          f"{summary['sync_beats']} beats in sync, {summary['unerased_checked']} unerased symbols "
          f"matched the transmitted frame, corrections {summary['fcorr']}, losses {summary['loss']}, "
          f"degenerate beats {summary['degen']}")
    if summary["loss"] != 1 or summary["degen"] == 0 or summary["sync_beats"] == 0:
        raise SystemExit("model: scenario outcome not as intended")


if __name__ == "__main__":
    main()
