#!/usr/bin/env python3
"""Check the LLR stream of a top-level run against the transmitted bits."""
import argparse
import json
import os
import sys

import numpy as np

SF_LEN = 8192
LLR_MAX = 15
SLOTS = 6
SAMPLE_BEATS = 64
# beats decoded at a time, so that a run of 2^22 symbols fits in memory
CHUNK_BEATS = 1 << 15

# A run of unerased symbols of one polarization counts as slipped or
# misaligned when, over a window of this many symbols, the LLR signs agree
# with the transmitted symbols turned by a quarter turn or taken one symbol
# early or late in at least SLIP_FIT of the bits, and with the transmitted
# symbols themselves in at most SLIP_MISFIT. At least half of the window's
# LLRs must be nonzero, so that a window of weak LLRs seldom fits by chance.
SLIP_WINDOW = 8
SLIP_FIT = 0.85
SLIP_MISFIT = 0.7

# An unerased bit at +-15 stands for an error probability of at most
# 1/(1 + e^15) when the LLRs are calibrated. The count of such bits with the
# wrong sign may reach the 1e-6 upper tail of a Poisson count whose mean is
# CONFIDENT_MARGIN times the saturated bits times that probability. The
# margin lets the DMP's noise variance, measured on one superframe of known
# symbols, be about 10 % low.
CONFIDENT_ERROR = 1.0 / (1.0 + np.exp(LLR_MAX))
CONFIDENT_MARGIN = 4.0
CONFIDENT_TAIL = 1e-6

# The bound holds for every unerased bit, so it holds as well for the bits of
# each kind of symbol on its own. With --by-kind the bound is applied to the
# payload, training words and pilots apart, because a fault on the few known
# symbols (clipped training-word corners) hides under the bound of the whole.
KIND_NAMES = ("payload", "training", "pilot")


def confident_limit(saturated):
    """Mean and largest allowed count of wrong unerased LLRs at +-15 among saturated ones."""
    mean = CONFIDENT_MARGIN * saturated * CONFIDENT_ERROR
    term = np.exp(-mean)
    below = term
    limit = 0
    while 1.0 - below > CONFIDENT_TAIL:
        limit += 1
        term *= mean / limit
        below += term
    return mean, limit


def read_truth(path, slot_bits):
    position, kind, labels, levels = [], [], [], []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            position.append(int(fields[1]))
            kind.append(int(fields[2]))
            levels.append([int(v) for v in fields[3:7]])
            labels.append(fields[7] + fields[8])
    bits = np.frombuffer("".join(labels).encode(), dtype=np.uint8) - ord("0")
    return (np.array(position), np.array(kind), bits.reshape(len(labels), 2, slot_bits),
            np.array(levels, dtype=np.int64).reshape(len(labels), 2, 2))


def turned_labels(levels, turns, dim_bits):
    """Label bits, slot 0 first, of the levels turned by quarter turns counter-clockwise."""
    corner = (1 << dim_bits) - 1
    value = (levels[..., 0] + 1j * levels[..., 1]) * 1j ** turns
    out = []
    for part in (np.rint(value.real), np.rint(value.imag)):
        index = ((part.astype(np.int64) + corner) // 2)
        code = index ^ (index >> 1)
        out += [(code >> (dim_bits - 1 - k)) & 1 for k in range(dim_bits)]
    return np.stack(out, axis=-1)


def slip_count(symbols, levels, slot_bits):
    """Wrong-sign LLRs on runs of one polarization that fit a turned or shifted transmission."""
    dim_bits = slot_bits // 2
    wrong_total, flagged_total, fits = 0, 0, {}
    for pol, (index, values) in enumerate(symbols):
        if len(index) < SLIP_WINDOW:
            continue
        decided = values != 0
        bits = decided.sum(axis=1)
        agree = {}
        for shift in (-1, 0, 1):
            other = np.clip(index + shift, 0, len(levels) - 1)
            inside = (index + shift >= 0) & (index + shift < len(levels))
            for turns in range(4):
                want = turned_labels(levels[other, pol], turns, dim_bits)
                hits = decided & ((values > 0) == (want == 0))
                agree[(turns, shift)] = np.where(inside, hits.sum(axis=1), 0)

        def window(series):
            total = np.concatenate([[0], np.cumsum(series)])
            return total[SLIP_WINDOW:] - total[:-SLIP_WINDOW]

        bits_w = window(bits)
        aligned_w = window(agree[(0, 0)])
        dominated = np.zeros(len(bits_w), dtype=bool)
        for key, series in agree.items():
            if key == (0, 0):
                continue
            fit = (window(series) >= SLIP_FIT * bits_w) & (aligned_w <= SLIP_MISFIT * bits_w) & \
                (2 * bits_w >= SLIP_WINDOW * slot_bits)
            if fit.any():
                fits[key] = fits.get(key, 0) + int(fit.sum())
            dominated |= fit
        # every symbol of a window that fits is slipped or misaligned
        cover = np.concatenate([[0], np.cumsum(dominated)])
        first = np.maximum(np.arange(len(index)) - SLIP_WINDOW + 1, 0)
        last = np.minimum(np.arange(len(index)), len(dominated) - 1)
        flagged = cover[last + 1] - cover[first] > 0
        wrong = bits - agree[(0, 0)]
        wrong_total += int(wrong[flagged].sum())
        flagged_total += int(flagged.sum())
    return wrong_total, flagged_total, fits


def read_dump(path, spc):
    users, datas = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 2:
                raise SystemExit(f"FAIL llr_input: {path}:{number} unparsed line")
            users.append(int(fields[0], 16))
            datas.append(fields[1])
    count = len(users)
    width = 60 * spc
    raw = np.frombuffer(bytes.fromhex("".join(d.zfill(width // 4) for d in datas)), dtype=np.uint8)
    # hex prints the most significant byte first, so reverse each beat's bytes
    raw = raw.reshape(count, width // 8)[:, ::-1]
    llr = np.empty((count, 2, spc, SLOTS), dtype=np.int8)
    weights = (1 << np.arange(5)).astype(np.int16)
    for lo in range(0, count, CHUNK_BEATS):
        bits = np.unpackbits(raw[lo:lo + CHUNK_BEATS], axis=1, bitorder="little").reshape(-1, 2, spc, SLOTS, 5)
        value = (bits.astype(np.int16) * weights).sum(axis=4)
        value[value >= 16] -= 32
        llr[lo:lo + CHUNK_BEATS] = value
    if 2 * spc + 1 < 63:
        words = np.array(users, dtype=np.int64)
        user = ((words[:, None] >> np.arange(2 * spc + 1)) & 1).astype(bool)
    else:
        user = np.array([[(u >> k) & 1 for k in range(2 * spc + 1)] for u in users], dtype=bool)
    return user[:, 0], user[:, 1:].reshape(count, 2, spc), llr


def score(start, erased, llr, spc, position, kind, labels, slot_bits, levels=None, index=None):
    """Align each run of beats between frame starts with a transmitted superframe and count errors.
    An index array (beats, P) given is filled with the transmitted symbol of every aligned position,
    erased or not, and -1 elsewhere."""
    count = len(start)
    # transmitted symbol index by superframe and position (inserted symbols have none)
    wraps = np.zeros(len(position), dtype=np.int64)
    known_pos = np.flatnonzero(position >= 0)
    steps = np.diff(position[known_pos]) < 0
    wraps[known_pos[1:]] = np.cumsum(steps)
    superframes = int(wraps.max()) + 1
    table = np.full((superframes, SF_LEN), -1, dtype=np.int64)
    table[wraps[known_pos], position[known_pos]] = known_pos

    # The beats before the first frame start belong to the superframe before
    # it, because valid beats carry consecutive symbols.
    first_start = np.flatnonzero(start)
    unaligned = 0
    if len(first_start):
        before = first_start[0] - SF_LEN // spc
        bounds = [(before, first_start[0])]
        bounds += list(zip(first_start, list(first_start[1:]) + [count]))
        unaligned += int((~erased[:max(before, 0)]).sum())
    else:
        bounds = []
        unaligned += int((~erased).sum())

    payload_bits = 0
    bit_errors = 0.0
    wrong_full = 0
    saturated = 0
    kind_wrong_full = np.zeros(len(KIND_NAMES), dtype=np.int64)
    kind_saturated = np.zeros(len(KIND_NAMES), dtype=np.int64)
    pol_wrong_full = np.zeros(2, dtype=np.int64)
    checked = 0
    pol_bits = np.zeros(2, dtype=np.int64)
    pol_errors = np.zeros(2)
    stream = [([], []), ([], [])]
    previous = None
    lanes = np.arange(spc)
    for lo, hi in bounds:
        beats = np.arange(max(lo, 0), hi)
        if len(beats) == 0:
            continue
        pos = (beats - lo)[:, None] * spc + lanes[None, :]
        inside = pos < SF_LEN
        unaligned += int((~erased[beats] & ~inside[:, None, :]).sum())
        open_symbols = ~erased[beats] & inside[:, None, :]
        if not open_symbols.any():
            continue
        pos = np.minimum(pos, SF_LEN - 1)
        signs = np.sign(llr[beats][..., :slot_bits])

        def agreement(k, rows):
            n = table[k][pos[rows]]
            use = open_symbols[rows] & (n >= 0)[:, None, :]
            want = 1 - 2 * labels[np.maximum(n, 0)].transpose(0, 2, 1, 3).astype(np.int64)
            hits = (signs[rows] == want) & use[..., None]
            return int(hits.sum()), int(use.sum()) * slot_bits

        sample = np.flatnonzero(open_symbols.any(axis=(1, 2)))[:SAMPLE_BEATS]
        best = None
        if previous is not None and previous + 1 < superframes:
            agree, total = agreement(previous + 1, sample)
            if total and agree >= 0.9 * total:
                best = previous + 1
        if best is None:
            best = max(range(superframes), key=lambda k: agreement(k, sample)[0])
        previous = best

        n = table[best][pos]
        if index is not None:
            index[beats] = np.where(inside, n, -1)
        missing = open_symbols & (n < 0)[:, None, :]
        unaligned += int(missing.sum())
        use = open_symbols & (n >= 0)[:, None, :]
        checked += int(use.sum())
        payload = use & (kind[np.maximum(n, 0)] == 0)[:, None, :]
        truth = labels[np.maximum(n, 0)].transpose(0, 2, 1, 3)
        values = llr[beats][..., :slot_bits]
        wrong = ((values > 0) & (truth == 1)) | ((values < 0) & (truth == 0))
        zero = values == 0
        bit_errors += float((wrong & payload[..., None]).sum()) + 0.5 * float((zero & payload[..., None]).sum())
        full = (np.abs(values) >= LLR_MAX) & use[..., None]
        wrong_full += int((wrong & full).sum())
        saturated += int(full.sum())
        symbol_kind = kind[np.maximum(n, 0)][:, None, :, None]
        for k in range(len(KIND_NAMES)):
            of_kind = full & (symbol_kind == k)
            kind_wrong_full[k] += int((wrong & of_kind).sum())
            kind_saturated[k] += int(of_kind.sum())
        payload_bits += int(payload.sum()) * slot_bits
        for pol in (0, 1):
            pol_bits[pol] += int(payload[:, pol].sum()) * slot_bits
            pol_wrong_full[pol] += int((wrong[:, pol] & full[:, pol]).sum())
            pol_errors[pol] += float((wrong[:, pol] & payload[:, pol, :, None]).sum()) + \
                0.5 * float((zero[:, pol] & payload[:, pol, :, None]).sum())
            keep = use[:, pol].reshape(-1)
            stream[pol][0].append(n.reshape(-1)[keep])
            stream[pol][1].append(values[:, pol].reshape(-1, slot_bits)[keep])

    ber = bit_errors / payload_bits if payload_bits else float("nan")
    pol_ber = [pol_errors[p] / pol_bits[p] if pol_bits[p] else float("nan") for p in (0, 1)]
    result = {"checked": checked, "payload_bits": payload_bits, "ber": ber, "wrong_full": wrong_full,
              "saturated": saturated, "pol_wrong_full": pol_wrong_full.tolist(),
              "kind_wrong_full": kind_wrong_full.tolist(), "kind_saturated": kind_saturated.tolist(),
              "unaligned": unaligned, "pol_bits": pol_bits.tolist(), "pol_ber": pol_ber}
    if levels is not None:
        symbols = [(np.concatenate(i) if i else np.zeros(0, dtype=np.int64),
                    np.concatenate(v) if v else np.zeros((0, slot_bits))) for i, v in stream]
        result["slip_wrong"], result["slip_symbols"], result["slip_fits"] = slip_count(symbols, levels, slot_bits)
    return result


def read_model_dump(path, spc):
    """LLR dump of the standalone model: clock, start, erasure string, then 12P LLRs."""
    starts, erasures, values, parts = [], [], [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 3 + 2 * spc * SLOTS or len(fields[2]) != 2 * spc:
                raise SystemExit(f"FAIL llr_input: {path}:{number} unparsed line")
            starts.append(fields[1] == "1")
            erasures.append(fields[2])
            values.append(fields[3:])
            if len(values) == CHUNK_BEATS:
                parts.append(np.array(values, dtype=np.float32))
                values = []
    if values:
        parts.append(np.array(values, dtype=np.float32))
    count = len(starts)
    llr = (np.concatenate(parts) if parts else np.zeros((0, 2 * spc * SLOTS), dtype=np.float32))
    llr = llr.reshape(count, 2, spc, SLOTS)
    erased = np.frombuffer("".join(erasures).encode(), dtype=np.uint8) == ord("1")
    return np.array(starts, dtype=bool), erased.reshape(count, 2, spc), llr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--llr", required=True, help="LLR dump of the run")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--float-llr", required=True, help="LLR dump of the floating-point model on the vector")
    parser.add_argument("--lock-optional", action="store_true",
                        help="only compare the wrong LLRs, for runs that need not reach LOCKED")
    parser.add_argument("--both-pols", action="store_true",
                        help="require unerased payload and the BER limit on each polarization")
    parser.add_argument("--no-ber-limit", action="store_true",
                        help="print the payload BER without a limit, for runs at the SNR of the BER target itself")
    parser.add_argument("--by-kind", action="store_true",
                        help="apply the bound on wrong LLRs at full magnitude to payload, training words and pilots apart")
    parser.add_argument("--case", default="acq_check", help="prefix of the check names in the FAIL lines")
    args = parser.parse_args()
    spc = args.spc

    with open(os.path.join(args.vec, "header.json")) as handle:
        header = json.load(handle)
    if header["spc"] != spc:
        print(f"FAIL {args.case}.llr_input: vector made for P={header['spc']}, run at P={spc}")
        return 1
    slot_bits = 2 * header["bits_per_dim"]
    position, kind, labels, levels = read_truth(os.path.join(args.vec, "truth.txt"), slot_bits)
    start, erased, llr = read_dump(args.llr, spc)
    count = len(start)
    print(f"acq_check: {count} LLR beats, {int(start.sum())} frame starts, "
          f"{int((~erased).sum())} unerased symbols of {erased.size}")

    rtl = score(start, erased, llr, spc, position, kind, labels, slot_bits, levels)
    mean, limit = confident_limit(rtl["saturated"])
    print(f"acq_check: {rtl['checked']} unerased symbols checked, {rtl['payload_bits']} payload bits, "
          f"BER {rtl['ber']:.3e}, unerased symbols without alignment {rtl['unaligned']}")
    print(f"acq_check: payload bits X {rtl['pol_bits'][0]} (BER {rtl['pol_ber'][0]:.3e}), "
          f"Y {rtl['pol_bits'][1]} (BER {rtl['pol_ber'][1]:.3e})")
    print(f"acq_check: {rtl['saturated']} unerased LLRs at full magnitude, {rtl['wrong_full']} of them wrong "
          f"(X {rtl['pol_wrong_full'][0]}, Y {rtl['pol_wrong_full'][1]}), limit {limit} "
          f"(Poisson mean {mean:.3g})")
    kind_limits = [confident_limit(n)[1] for n in rtl["kind_saturated"]]
    print("acq_check: by kind, wrong of unerased LLRs at full magnitude (limit): " + ", ".join(
        f"{name} {w} of {n} ({limit_k})" for name, w, n, limit_k in
        zip(KIND_NAMES, rtl["kind_wrong_full"], rtl["kind_saturated"], kind_limits)))
    fits = ", ".join(f"{turns} quarter turns {shift:+d} symbol: {count} windows"
                     for (turns, shift), count in sorted(rtl["slip_fits"].items()))
    print(f"acq_check: {rtl['slip_symbols']} unerased symbols slipped or misaligned, "
          f"{rtl['slip_wrong']} of their LLRs with the wrong sign{' (' + fits + ')' if fits else ''}")
    f_start, f_erased, f_llr = read_model_dump(args.float_llr, spc)
    reference = score(f_start, f_erased, f_llr, spc, position, kind, labels, slot_bits)
    print(f"acq_check: floating-point model on the same vector: {reference['checked']} unerased symbols checked, "
          f"BER {reference['ber']:.3e}, {reference['saturated']} LLRs at full magnitude, "
          f"{reference['wrong_full']} of them wrong")

    failures = []
    if rtl["wrong_full"] > limit:
        failures.append(("llr_confident", f"{rtl['wrong_full']} unerased LLRs wrong at full magnitude of "
                         f"{rtl['saturated']}, limit {limit}"))
    if args.by_kind:
        for name, wrong, total, limit_k in zip(KIND_NAMES, rtl["kind_wrong_full"], rtl["kind_saturated"], kind_limits):
            if wrong > limit_k:
                failures.append((f"llr_confident_{name}", f"{wrong} unerased LLRs of {name} symbols wrong at full "
                                 f"magnitude of {total}, limit {limit_k}"))
    if rtl["wrong_full"] > reference["wrong_full"]:
        failures.append(("llr_float", f"{rtl['wrong_full']} unerased LLRs wrong at full magnitude, the "
                         f"floating-point model gives {reference['wrong_full']}"))
    if rtl["slip_wrong"]:
        failures.append(("llr_slip", f"{rtl['slip_wrong']} unerased LLRs with the wrong sign on slipped or "
                         "misaligned symbols"))
    if args.both_pols and (rtl["payload_bits"] or not args.lock_optional):
        for pol, name in enumerate("XY"):
            if rtl["pol_bits"][pol] == 0:
                failures.append((f"llr_payload_{name.lower()}", f"no unerased payload LLRs on polarization {name}"))
            elif rtl["pol_ber"][pol] > 2e-2 and not args.no_ber_limit:
                failures.append((f"llr_ber_{name.lower()}",
                                 f"BER {rtl['pol_ber'][pol]:.3e} above 2e-2 on polarization {name}"))
    if rtl["unaligned"]:
        failures.append(("llr_unaligned", f"{rtl['unaligned']} unerased symbols outside a known frame alignment"))
    if not args.lock_optional and rtl["payload_bits"] == 0:
        failures.append(("llr_payload", "no unerased payload LLRs to check"))
    if rtl["payload_bits"] and rtl["ber"] > 2e-2 and not args.no_ber_limit:
        failures.append(("llr_ber", f"BER {rtl['ber']:.3e} above 2e-2 on a vector with "
                         f"{header['params'].get('margin', 0)} dB margin"))
    for check, detail in failures:
        print(f"FAIL {args.case}.{check}: {detail}")
    if failures:
        return 1
    print("PASS acq_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
