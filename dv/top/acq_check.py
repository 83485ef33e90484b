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


def read_truth(path, slot_bits):
    position, kind, labels = [], [], []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            position.append(int(fields[1]))
            kind.append(int(fields[2]))
            labels.append(fields[7] + fields[8])
    bits = np.frombuffer("".join(labels).encode(), dtype=np.uint8) - ord("0")
    return np.array(position), np.array(kind), bits.reshape(len(labels), 2, slot_bits)


def read_dump(path, spc):
    users, datas = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 2:
                raise SystemExit(f"FAIL {path}:{number} unparsed line")
            users.append(int(fields[0], 16))
            datas.append(fields[1])
    count = len(users)
    width = 60 * spc
    raw = np.frombuffer(bytes.fromhex("".join(d.zfill(width // 4) for d in datas)), dtype=np.uint8)
    # hex prints the most significant byte first, so reverse each beat's bytes
    raw = raw.reshape(count, width // 8)[:, ::-1]
    bits = np.unpackbits(raw, axis=1, bitorder="little").reshape(count, 2, spc, SLOTS, 5)
    llr = (bits * (1 << np.arange(5))).sum(axis=4).astype(np.int64)
    llr[llr >= 16] -= 32
    user = np.array([[(u >> k) & 1 for k in range(2 * spc + 1)] for u in users], dtype=bool)
    return user[:, 0], user[:, 1:].reshape(count, 2, spc), llr


def score(start, erased, llr, spc, position, kind, labels, slot_bits):
    """Align each run of beats between frame starts with a transmitted superframe and count errors."""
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
    checked = 0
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
        wrong_full += int((wrong & (np.abs(values) >= LLR_MAX) & use[..., None]).sum())
        payload_bits += int(payload.sum()) * slot_bits

    ber = bit_errors / payload_bits if payload_bits else float("nan")
    return {"checked": checked, "payload_bits": payload_bits, "ber": ber, "wrong_full": wrong_full,
            "unaligned": unaligned}


def read_model_dump(path, spc):
    """LLR dump of the standalone model: clock, start, erasure string, then 12P LLRs."""
    starts, erasures, values = [], [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 3 + 2 * spc * SLOTS or len(fields[2]) != 2 * spc:
                raise SystemExit(f"FAIL {path}:{number} unparsed line")
            starts.append(fields[1] == "1")
            erasures.append([c == "1" for c in fields[2]])
            values.append([float(v) for v in fields[3:]])
    count = len(starts)
    llr = np.array(values, dtype=float).reshape(count, 2, spc, SLOTS)
    return np.array(starts, dtype=bool), np.array(erasures, dtype=bool).reshape(count, 2, spc), llr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vec", required=True, help="chan.py output directory")
    parser.add_argument("--llr", required=True, help="LLR dump of the run")
    parser.add_argument("--spc", type=int, required=True)
    parser.add_argument("--float-llr", required=True, help="LLR dump of the floating-point model on the vector")
    parser.add_argument("--lock-optional", action="store_true",
                        help="only compare the wrong LLRs, for runs that need not reach LOCKED")
    args = parser.parse_args()
    spc = args.spc

    with open(os.path.join(args.vec, "header.json")) as handle:
        header = json.load(handle)
    if header["spc"] != spc:
        print(f"FAIL vector made for P={header['spc']}, run at P={spc}")
        return 1
    slot_bits = 2 * header["bits_per_dim"]
    position, kind, labels = read_truth(os.path.join(args.vec, "truth.txt"), slot_bits)
    start, erased, llr = read_dump(args.llr, spc)
    count = len(start)
    print(f"acq_check: {count} LLR beats, {int(start.sum())} frame starts, "
          f"{int((~erased).sum())} unerased symbols of {erased.size}")

    rtl = score(start, erased, llr, spc, position, kind, labels, slot_bits)
    print(f"acq_check: {rtl['checked']} unerased symbols checked, {rtl['payload_bits']} payload bits, "
          f"BER {rtl['ber']:.3e}, wrong LLRs at full magnitude {rtl['wrong_full']}, "
          f"unerased symbols without alignment {rtl['unaligned']}")
    f_start, f_erased, f_llr = read_model_dump(args.float_llr, spc)
    reference = score(f_start, f_erased, f_llr, spc, position, kind, labels, slot_bits)
    print(f"acq_check: floating-point model on the same vector: {reference['checked']} unerased symbols checked, "
          f"BER {reference['ber']:.3e}, wrong LLRs at full magnitude {reference['wrong_full']}")

    failures = []
    if rtl["wrong_full"] > reference["wrong_full"]:
        failures.append(f"{rtl['wrong_full']} wrong LLRs at full magnitude, the floating-point model gives "
                        f"{reference['wrong_full']}")
    if rtl["unaligned"]:
        failures.append(f"{rtl['unaligned']} unerased symbols outside a known frame alignment")
    if not args.lock_optional and rtl["payload_bits"] == 0:
        failures.append("no unerased payload LLRs to check")
    if rtl["payload_bits"] and rtl["ber"] > 2e-2:
        failures.append(f"BER {rtl['ber']:.3e} above 2e-2 on a vector with {header['params'].get('margin', 0)} dB "
                        "margin")
    if failures:
        print("FAIL " + "; ".join(failures))
        return 1
    print("PASS acq_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
