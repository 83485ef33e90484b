"""SNR of a symbol stream dump of the standalone model against the transmitted symbols."""
import os

import numpy as np

# symbols a stream is aligned on at a time, and the search around the last offset
ALIGN_BLOCK = 4096
ALIGN_REACH = 3
# a block is aligned when the differential correlation reaches this share of its norms
ALIGN_LEVEL = 0.3


def read_stream(path, spc, use_float):
    """Clocks and symbols (2, beats * P) of a stream dump, fixed (hex) or floating-point (decimal)."""
    clocks, rows = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            fields = line.split()
            if use_float:
                if len(fields) != 3 + 4 * spc:
                    raise SystemExit(f"FAIL {path}:{number} unparsed line")
                rows.append(np.array(fields[3:], dtype=np.float64))
            else:
                if len(fields) != 4 or len(fields[3]) != 10 * spc:
                    raise SystemExit(f"FAIL {path}:{number} unparsed line")
                rows.append(fields[3])
            clocks.append(int(fields[0]))
    count = len(clocks)
    if use_float:
        values = np.array(rows).reshape(count, 2 * spc, 2) if count else np.zeros((0, 2 * spc, 2))
        sym = values[..., 0] + 1j * values[..., 1]
    else:
        # 10-bit fields, {Q,I} per symbol, symbol 0 in the low bits
        raw = np.frombuffer(bytes.fromhex("".join(rows)), dtype=np.uint8).reshape(count, 5 * spc)[:, ::-1]
        bits = np.unpackbits(raw, axis=1, bitorder="little").reshape(count, 4 * spc, 10).astype(np.int64)
        values = (bits << np.arange(10)).sum(axis=2)
        values[values >= 512] -= 1024
        sym = values[:, 0::2] + 1j * values[:, 1::2]
    sym = sym.reshape(count, 2, spc).transpose(1, 0, 2).reshape(2, -1)
    return np.array(clocks, dtype=np.int64), sym


def read_sent(vec):
    """Transmitted symbols (2, n) in levels (odd integers)."""
    rows = []
    with open(os.path.join(vec, "truth.txt")) as handle:
        for line in handle:
            if not line.startswith("#"):
                rows.append(line.split()[3:7])
    levels = np.array(rows, dtype=np.int64)
    return np.stack([levels[:, 0] + 1j * levels[:, 1], levels[:, 2] + 1j * levels[:, 3]])


def differential(z):
    return z[..., 1:] * np.conj(z[..., :-1])


def match(y, d_sent, at, offsets):
    """Best (metric, source, conjugated, offset) of block y over the given offsets."""
    d_y = differential(y)
    norm = np.linalg.norm(d_y)
    best = (0.0, 0, False, 0)
    for offset in offsets:
        first = at + offset
        if first < 0 or first + len(d_y) > d_sent.shape[1]:
            continue
        for source in (0, 1):
            part = d_sent[source, first:first + len(d_y)]
            scale = norm * np.linalg.norm(part)
            if scale == 0:
                continue
            for conj in (False, True):
                value = abs(np.vdot(part, np.conj(d_y) if conj else d_y)) / scale
                if value > best[0]:
                    best = (value, source, conj, offset)
    return best


def search(y, d_sent, at):
    """Full search of block y (at stream index at) over the transmitted stream by FFT correlation."""
    d_y = differential(y)
    size = 1 << int(np.ceil(np.log2(d_sent.shape[1] + len(d_y))))
    best = (0.0, 0, False, 0)
    norm = np.linalg.norm(d_y)
    energy = np.cumsum(np.abs(d_sent) ** 2, axis=1)
    energy = np.concatenate([np.zeros((2, 1)), energy], axis=1)
    for conj in (False, True):
        probe = np.conj(d_y) if conj else d_y
        corr = np.fft.ifft(np.fft.fft(d_sent, size, axis=1) * np.conj(np.fft.fft(probe, size)), axis=1)
        corr = np.abs(corr[:, :d_sent.shape[1] - len(d_y) + 1])
        span = np.sqrt(np.maximum(energy[:, len(d_y):] - energy[:, :-len(d_y)], 1e-30))
        metric = corr / (span * norm)
        source, first = np.unravel_index(np.argmax(metric), metric.shape)
        if metric[source, first] > best[0]:
            best = (float(metric[source, first]), int(source), conj, int(first) - at)
    return best


def align(y, sent):
    """Aligned pieces (start, end, source, conjugated, offset) of both outputs of a stream.

    Each block of ALIGN_BLOCK symbols is matched against the transmitted
    symbols by the correlation of the symbol-to-symbol products, which holds
    under a carrier offset and phase noise. A block is looked for around the
    last offset first and in the whole stream when that fails.
    """
    d_sent = differential(sent)
    pieces = []
    for pol in (0, 1):
        last = None
        for start in range(0, y.shape[1] - ALIGN_BLOCK + 1, ALIGN_BLOCK):
            block = y[pol, start:start + ALIGN_BLOCK]
            found = None
            if last is not None:
                found = match(block, d_sent, start, range(last - ALIGN_REACH, last + ALIGN_REACH + 1))
            if found is None or found[0] < ALIGN_LEVEL:
                found = search(block, d_sent, start)
            if found[0] < ALIGN_LEVEL:
                last = None
                continue
            _, source, conj, last = found
            pieces.append((pol, start, start + ALIGN_BLOCK, source, conj, last))
    return pieces


def carrier(product, fit):
    """Carrier frequency in rad per symbol of the products of received and conjugated sent symbols.

    The symbol-to-symbol estimate leaves an error of about 1e-3 rad per
    symbol over a piece, which turns by radians across it, so the line
    through the unwrapped phases of blocks of fit symbols refines it.
    """
    step = np.angle(np.vdot(product[:-1], product[1:]))
    blocks = len(product) // fit
    turned = (product * np.exp(-1j * step * np.arange(len(product))))[:blocks * fit].reshape(blocks, fit)
    phase = np.unwrap(np.angle(turned.sum(axis=1)))
    if blocks < 2:
        return step
    return step + np.polyfit(np.arange(blocks) * fit, phase, 1)[0]


def snr(y, sent, pieces, fit, energy, derotate=False):
    """Es/N0 in dB over the aligned pieces, with gain and phase fitted by least squares per block of fit symbols.

    The residual of each fit is scaled by fit / (fit - 1) for the complex
    gain it takes, and the signal is the fitted gain on the grid's mean
    energy. With derotate a carrier frequency is estimated on each piece and
    removed first, for streams ahead of the offset correction.
    """
    signal, noise, used = 0.0, 0.0, 0
    for pol, start, end, source, conj, offset in pieces:
        received = y[pol, start:end]
        received = np.conj(received) if conj else received
        wanted = sent[source, start + offset:end + offset]
        if derotate:
            received = received * np.exp(-1j * carrier(received * np.conj(wanted), fit) * np.arange(len(received)))
        blocks = len(received) // fit
        r = received[:blocks * fit].reshape(blocks, fit)
        w = wanted[:blocks * fit].reshape(blocks, fit)
        gain = np.sum(r * np.conj(w), axis=1) / np.sum(np.abs(w) ** 2, axis=1)
        error = r - gain[:, None] * w
        signal += float(np.sum(np.abs(gain) ** 2)) * energy * fit
        noise += float(np.sum(np.abs(error) ** 2)) * fit / (fit - 1)
        used += blocks * fit
    if used == 0 or noise == 0:
        return float("nan"), 0
    return 10 * np.log10(signal / noise), used
