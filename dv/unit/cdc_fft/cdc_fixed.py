"""Fixed-point reference of the CDC datapath, written from the unit chapter."""
import math

import numpy as np

DATA_W = 15
TW_FRAC = 14


def rnd_sat(value, shift, out_w):
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    return np.clip(value, -(1 << (out_w - 1)), (1 << (out_w - 1)) - 1)


def bit_reverse(value, bits):
    out = 0
    for i in range(bits):
        out = (out << 1) | ((value >> i) & 1)
    return out


def twiddle(index):
    return (int(round(16384 * math.cos(2 * math.pi * index / 256))),
            int(round(-16384 * math.sin(2 * math.pi * index / 256))))


def fft_fixed(x_re, x_im, inverse=False, clipped=None):
    """Radix-2 DIF pipeline of the chapter. Inputs are (frames, N) integer arrays.

    If clipped is a boolean array of frames, frames where any stage saturated are marked.
    """
    x_re = np.array(x_re, dtype=np.int64)
    x_im = np.array(x_im, dtype=np.int64)
    n_pts = x_re.shape[1]
    log_n = n_pts.bit_length() - 1
    for stage in range(log_n):
        half = n_pts >> (stage + 1)
        scale = stage % 2
        n = np.arange(n_pts // 2)
        pos = n % half
        top = (n // half) * 2 * half + pos
        bot = top + half
        tw = np.array([twiddle(int(m) * (256 // n_pts)) for m in (pos << stage)], dtype=np.int64)
        w_re = tw[:, 0]
        w_im = -tw[:, 1] if inverse else tw[:, 1]
        a_re, a_im = x_re[:, top], x_im[:, top]
        b_re, b_im = x_re[:, bot], x_im[:, bot]
        d_re = a_re - b_re
        d_im = a_im - b_im
        new_re = x_re.copy()
        new_im = x_im.copy()
        if clipped is not None:
            limit = 1 << (DATA_W - 1)
            for raw, shift in ((a_re + b_re, scale), (a_im + b_im, scale),
                               (d_re * w_re - d_im * w_im, TW_FRAC + scale),
                               (d_re * w_im + d_im * w_re, TW_FRAC + scale)):
                rounded = (raw + ((1 << shift) >> 1)) >> shift
                clipped |= np.any((rounded >= limit) | (rounded < -limit), axis=1)
        new_re[:, top] = rnd_sat(a_re + b_re, scale, DATA_W)
        new_im[:, top] = rnd_sat(a_im + b_im, scale, DATA_W)
        new_re[:, bot] = rnd_sat(d_re * w_re - d_im * w_im, TW_FRAC + scale, DATA_W)
        new_im[:, bot] = rnd_sat(d_re * w_im + d_im * w_re, TW_FRAC + scale, DATA_W)
        x_re, x_im = new_re, new_im
    order = [bit_reverse(k, log_n) for k in range(n_pts)]
    return x_re[:, order], x_im[:, order]


def fft_scale(n_pts):
    return 2.0 ** -((n_pts.bit_length() - 1) // 2)


def pack_words(re, im, width):
    """Pack (frames, N) parts into hex lines, word k = {im, re} at bits k*2w."""
    mask = (1 << width) - 1
    lines = []
    for row_re, row_im in zip(re, im):
        value = 0
        for k in range(len(row_re) - 1, -1, -1):
            value = (value << (2 * width)) | ((int(row_im[k]) & mask) << width) | (int(row_re[k]) & mask)
        lines.append(format(value, "x"))
    return lines


def unpack_words(line, count, width):
    value = int(line, 16)
    mask = (1 << width) - 1
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for k in range(count):
        word = value >> (k * 2 * width)
        r = word & mask
        i = (word >> width) & mask
        re[k] = r - (1 << width) if r >> (width - 1) else r
        im[k] = i - (1 << width) if i >> (width - 1) else i
    return re, im
