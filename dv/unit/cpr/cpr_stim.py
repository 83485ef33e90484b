"""Test-phase table, slicer and distance metric of the CPR chapter, for building the directed stimulus."""
import math
import numpy as np

GRID = {0: 128, 1: 57, 2: 28}
LEVEL_BITS = {0: 1, 1: 2, 2: 3}
SHIFT = {0: 5, 1: 4, 2: 3}


def table():
    cos_q = [round(1024 * math.cos(2 * math.pi * i / 1024)) for i in range(256)]
    sin_q = [round(1024 * math.sin(2 * math.pi * i / 1024)) for i in range(256)]
    cos_t, sin_t = [], []
    for a in range(1024):
        q, i = a >> 8, a & 255
        c, s = cos_q[i], sin_q[i]
        cos_t.append([c, -s, -c, s][q])
        sin_t.append([s, c, -s, -c][q])
    return np.array(cos_t), np.array(sin_t)


COS, SIN = table()


def test_phases(tests):
    addr = [((b - tests // 2) * (256 // tests)) % 1024 for b in range(tests)]
    return COS[addr], SIN[addr]


def rnd_sat(v, shift, width):
    v = (np.asarray(v, dtype=np.int64) + (1 << (shift - 1))) >> shift
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(v, lo, hi)


def slice_dim(r, mod):
    m = LEVEL_BITS[mod]
    levels = 1 << m
    d = GRID[mod]
    idx = np.clip(np.floor_divide(r, 2 * d) + levels // 2, 0, levels - 1)
    value = (2 * idx - (levels - 1)) * d
    return idx, value


def metric(x_i, x_q, mod, tests):
    """Distances d and decision values per symbol and test phase."""
    tc, ts = test_phases(tests)
    x_i = x_i[:, None].astype(np.int64)
    x_q = x_q[:, None].astype(np.int64)
    r_i = (x_i * tc + x_q * ts) >> 10
    r_q = (x_q * tc - x_i * ts) >> 10
    _, v_i = slice_dim(r_i, mod)
    _, v_q = slice_dim(r_q, mod)
    e_i, e_q = r_i - v_i, r_q - v_q
    mag_i = np.where(e_i >= 0, e_i, -e_i - 1)
    mag_q = np.where(e_q >= 0, e_q, -e_q - 1)
    a_i = np.minimum(mag_i >> SHIFT[mod], 7)
    a_q = np.minimum(mag_q >> SHIFT[mod], 7)
    d = np.minimum(a_i * a_i + a_q * a_q, 63)
    return d, v_i, v_q
