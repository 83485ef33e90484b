"""Hard decisions on the CPR output and erasures at the DMP's input, against the transmitted symbols."""
import os

import numpy as np

from common import Truth, read_llr
import stream_snr

# symbols per polarization over which a quadrant and gain are taken
HARD_BLOCK = 1024
ERASE_BLOCK = 32
# a block of the FRM output counts as aligned and unslipped when its least-squares gain on the
# transmitted symbols is above this share of the grid's scale and turned by less than 45 degrees
ERASE_GAIN = 0.5
DMP_LATENCY = 8


def gray(levels, dim_bits):
    index = (levels.astype(np.int64) + (1 << dim_bits) - 1) // 2
    return index ^ (index >> 1)


def slice_levels(values, dim_bits):
    """Odd levels of the nominal slicer, values already in grid steps."""
    top = (1 << dim_bits) - 1
    return np.clip(2 * np.floor(values / 2) + 1, -top, top)


def bit_errors(received, sent, dim_bits):
    flips = gray(slice_levels(received.real, dim_bits), dim_bits) ^ gray(sent.real, dim_bits)
    flips = np.stack([flips, gray(slice_levels(received.imag, dim_bits), dim_bits) ^ gray(sent.imag, dim_bits)])
    return sum(int(np.sum((flips >> k) & 1)) for k in range(dim_bits))


def hard(symbols, sent, kinds, step, dim_bits, window=None):
    """Bit error rate of the CPR output sliced at the grid step, and its least-squares gain, over the
    payload symbols of the aligned pieces. The quadrant is resolved per block of HARD_BLOCK symbols
    from the phase of the gain; the gain itself is not removed. A window (first, end) of transmitted
    symbols keeps only the blocks that lie inside it."""
    pieces = stream_snr.align(symbols, sent)
    errors = bits = 0
    gains = []
    for pol, start, end, source, conj, offset in pieces:
        received = symbols[pol, start:end] / step
        received = np.conj(received) if conj else received
        wanted = sent[source, start + offset:end + offset]
        payload = kinds[start + offset:end + offset] == 0
        blocks = len(received) // HARD_BLOCK
        if blocks == 0:
            continue
        r = received[:blocks * HARD_BLOCK].reshape(blocks, HARD_BLOCK)
        w = wanted[:blocks * HARD_BLOCK].reshape(blocks, HARD_BLOCK)
        p = payload[:blocks * HARD_BLOCK].reshape(blocks, HARD_BLOCK)
        if window is not None:
            first = start + offset + HARD_BLOCK * np.arange(blocks)
            inside = (first >= window[0]) & (first + HARD_BLOCK <= window[1])
            r, w, p = r[inside], w[inside], p[inside]
            if len(r) == 0:
                continue
        gain = np.sum(r * np.conj(w), axis=1) / np.sum(np.abs(w) ** 2, axis=1)
        turn = np.round(np.angle(gain) / (np.pi / 2))
        r = r * np.exp(-1j * np.pi / 2 * turn)[:, None]
        gains += list(np.abs(gain))
        errors += bit_errors(r[p], w[p], dim_bits)
        bits += int(p.sum()) * 2 * dim_bits
    return {"hard_ber": errors / bits if bits else float("nan"), "hard_bits": bits,
            "gain": float(np.mean(gains)) if gains else float("nan")}


def erasures(vec, run, spc, locked, step, use_float):
    """Erased payload bits from the first LOCKED on, in all and in blocks of the FRM output that are
    aligned and turned right, and the LLR bit error rate of the unerased payload bits."""
    truth = Truth(vec)
    kind, levels, slot_bits = truth.kind, truth.levels, truth.slot_bits
    dump = read_llr(run, spc, locked)
    clocks, erased, llr = dump.clocks, dump.erased, dump.llr
    frm_clocks, frm = stream_snr.read_stream(os.path.join(run, "frm.txt"), spc, use_float)
    frm = frm.reshape(2, -1, spc).transpose(1, 0, 2)
    at = np.searchsorted(frm_clocks, clocks - DMP_LATENCY)
    if len(clocks) == 0 or np.any(at >= len(frm_clocks)) or np.any(frm_clocks[np.minimum(at, len(frm_clocks) - 1)]
                                                                    != clocks - DMP_LATENCY):
        raise RuntimeError("LLR beats without their FRM beat")
    frm = frm[at] / step

    scored = truth.score(dump, slips=False)
    index = scored["index"]
    aligned = index >= 0
    payload = aligned & (kind[np.maximum(index, 0)] == 0)
    total = clean = every = 0
    for pol in (0, 1):
        y = frm[:, pol, :].reshape(-1)
        sent = levels[np.maximum(index, 0), pol, 0] + 1j * levels[np.maximum(index, 0), pol, 1]
        sent = np.where(aligned, sent, 0).reshape(-1)
        blocks = len(y) // ERASE_BLOCK
        y = y[:blocks * ERASE_BLOCK].reshape(blocks, ERASE_BLOCK)
        w = sent[:blocks * ERASE_BLOCK].reshape(blocks, ERASE_BLOCK)
        gain = np.sum(y * np.conj(w), axis=1) / np.maximum(np.sum(np.abs(w) ** 2, axis=1), 1e-9)
        good = (np.abs(gain) >= ERASE_GAIN) & (np.abs(np.angle(gain)) < np.pi / 4)
        pay = payload.reshape(-1)[:blocks * ERASE_BLOCK].reshape(blocks, ERASE_BLOCK)
        gone = erased[:, pol, :].reshape(-1)[:blocks * ERASE_BLOCK].reshape(blocks, ERASE_BLOCK)
        total += int(pay.sum())
        every += int((pay & gone).sum())
        clean += int((pay & gone & good[:, None]).sum())
    # unerased payload LLRs at 0, which the count takes as half an error
    open_payload = (payload[:, None, :] & ~erased)[..., None]
    zeros = int(np.sum((llr[..., :slot_bits] == 0) & open_payload))
    opened = int(np.sum(open_payload)) * slot_bits
    return {"open_ber": scored["ber"], "open_bits": scored["payload_bits"],
            "open_zero": zeros / opened if opened else float("nan"),
            "erased_all": every / total if total else float("nan"),
            "erased_clean": clean / total if total else float("nan")}
