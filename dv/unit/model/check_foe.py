#!/usr/bin/env python3
"""FOE model: coarse estimate against the true offset, derotation, correction and fine-loop steps."""
import math
import sys

import numpy as np

from common import SPC, Checker, main_guard, run_unit

FO_COARSE, EQ_RDE = 5, 6


def main():
    checker = Checker("model_foe")
    rng = np.random.default_rng(95)
    offset = 0.0431  # cycles per symbol
    beats = 600
    count = beats * SPC
    qpsk = (rng.choice([-1, 1], (2, count)) + 1j * rng.choice([-1, 1], (2, count))) * 128
    ramp = np.exp(2j * np.pi * (offset * np.arange(count) + 0.3))
    noise = rng.normal(0, 4, (2, count)) + 1j * rng.normal(0, 4, (2, count))
    x = np.round(qpsk * ramp + noise)

    rows, arrivals = [], []
    b = 0
    plan_state = []
    while b < beats:
        state = FO_COARSE if b < 400 else EQ_RDE
        corr = int(b == 450)
        res_valid = int(500 <= b < 600)
        idle = b > 0 and rng.random() < 0.1
        fields = [0 if idle else 1, b % (8192 // SPC), 0, state, 7, int(res_valid and not idle), 500, int(corr and not idle), 0]
        if idle:
            fields += [0] * 4 * SPC
        else:
            for p in range(2):
                for v in x[p, b * SPC:(b + 1) * SPC]:
                    fields += [int(v.real), int(v.imag)]
            arrivals.append(len(rows))
            plan_state.append(state)
            b += 1
        rows.append(" ".join(str(v) for v in fields))
    rows += ["0 0 0 %d 7 0 0 0 0 " % EQ_RDE + " ".join(["0 0"] * 2 * SPC)] * 6
    out = run_unit("foe", 1, rows, "foe")

    fo = [int(r[1]) for r in out]
    done = [int(r[2]) for r in out]
    truth = offset * 2 ** 20
    loaded = next((c for c in range(len(out)) if done[c]), None)
    estimate = fo[loaded] if loaded is not None else None
    # float estimator on the same taken beats (1 to 128, beat 0 arrives while the state is IDLE)
    ideal = 0
    for beat in range(1, 129):
        for p in range(2):
            z = x[p, beat * SPC:(beat + 1) * SPC] ** 4
            ideal += np.sum(z[1:] * np.conj(z[:-1]))
    ideal = np.angle(ideal) / (8 * np.pi) * 2 ** 20
    checker.check("foe coarse", estimate is not None and abs(estimate - ideal) <= 8 and abs(estimate - truth) < 400,
                  f"F {estimate}, float estimator {ideal:.1f}, true offset {truth:.1f}")
    # N-th taken beat is beat 127 after FO_COARSE is entered; report the clocks to fo_est for the record
    if loaded is not None:
        entry = 1
        taken = arrivals[entry + 127] if len(arrivals) > entry + 127 else None
        print(f"info foe: fo_est changes {loaded - taken if taken else None} clocks after the 128th taken beat")

    # derotation: every output equals rs(x * phasor) with the exported phasor, and the
    # 4th-power phase stops turning once F has reached the ramp
    exact_errors = 0
    angles = []
    index = 0
    for c, r in enumerate(out):
        if r[0] != "1":
            continue
        marker = r.index("p")
        y = np.array([float(v) for v in r[3:marker]]).reshape(-1, 2) @ [1, 1j]
        ph = np.array([float(v) for v in r[marker + 1:]]).reshape(-1, 2) @ [1, 1j]
        for p in range(2):
            for k in range(min(SPC, 16)):
                v = x[p, index * SPC + k] * ph[k]
                want = complex(max(-512, min(511, math.floor((v.real + 512) / 1024))),
                               max(-512, min(511, math.floor((v.imag + 512) / 1024))))
                if y[p * SPC + k] != want:
                    exact_errors += 1
        if 200 < index < 400 or index > 460:
            angles.append((index, np.angle(np.mean(y[:SPC] ** 4))))
        index += 1
    checker.check("foe derotation", exact_errors == 0, f"{exact_errors} symbols differ from rs(x * phasor)")
    # the 4th-power phase of the output turns by the estimate's residual only
    settled = [(i, a) for i, a in angles if 200 < i < 400]
    slope = np.polyfit([i for i, _ in settled], np.unwrap([a for _, a in settled]), 1)[0] if settled else 99
    expect = 2 * np.pi * 4 * SPC * (offset - (estimate or 0) / 2 ** 20)
    checker.check("foe settled", abs(slope - expect) < 0.1 * abs(expect) + 0.002,
                  f"4th-power phase turns {slope:.4f} rad per beat, residual offset predicts {expect:.4f}")

    # +Rs/4 correction and the fine loop (100 words of 500 at P=8 add 100 * floor(2000 / 8) to freq_reg)
    after_corr = fo[arrivals[449] + 2]
    final = fo[-1]
    want_corr = estimate + 2 ** 18 if estimate is not None else None
    if want_corr is not None and want_corr >= 2 ** 19:
        want_corr -= 2 ** 20
    step = 100 * ((500 * 4) >> int(math.log2(SPC)))
    checker.check("foe correction", after_corr == want_corr, f"F {after_corr} after +Rs/4, expected {want_corr}")
    checker.check("foe fine loop", want_corr is not None and final == want_corr + (step >> 12),
                  f"F {final} after 100 residual words, expected {want_corr + (step >> 12) if want_corr else None}")
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main_guard(main))
