"""Bit-exact model of dvk_cpr, written from the unit's chapter."""
import math
import numpy as np

GRID = {0: 128, 1: 57, 2: 28}
LEVEL_BITS = {0: 1, 1: 2, 2: 3}
SHIFT = {0: 3, 1: 2, 2: 1}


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


def window_best(d):
    """Winning test phase of every symbol; symbols past the end are left -1."""
    n, tests = d.shape
    run = np.concatenate([np.zeros((1, tests), np.int64), np.cumsum(d, axis=0) % 4096])
    best = np.full(n, -1)
    for j in range(n):
        hi = j + 16
        lo = j - 17
        if hi >= n:
            continue
        g_hi = run[hi + 1]
        g_lo = run[lo + 1] if lo >= 0 else np.zeros(tests, np.int64)
        w = (g_hi - g_lo) % 4096
        best[j] = int(np.argmin(w))
    return best


def unwrap(best, spc, tests):
    """Quadrant of every symbol of the main output, beat by beat."""
    prev = tests // 2
    carry = 0
    quad = np.zeros(len(best), np.int64)
    for j, b in enumerate(best):
        step = b - prev
        corr = 1 if step < -tests // 2 else (-1 if step > tests // 2 else 0)
        carry = (carry + corr) % 4
        quad[j] = carry
        prev = b
    return quad


def run(beats, phasors, suspects, beat_nums, mod, spc, tests=32):
    """Expected outputs of one segment of valid beats (from reset or restart).

    beats: array (nb, 2, spc) of complex ints (I + jQ) as int pairs.
    Returns dicts of main and decision outputs keyed by beat index.
    """
    nb = beats.shape[0]
    grad = min(spc, 16)
    ahead = -(-16 // spc)
    ahead_dec = (grad + 15) // spc
    n_main = max(nb - ahead, 0)
    n_dec = max(nb - ahead_dec, 0)
    main = {}
    dec = {}
    per_pol = []
    for pol in range(2):
        x = beats[:, pol, :].reshape(-1)
        x_i = np.real(x).astype(np.int64)
        x_q = np.imag(x).astype(np.int64)
        d, v_i, v_q = metric(x_i, x_q, mod, tests)
        best = window_best(d)
        quad = unwrap(best[: n_main * spc], spc, tests)
        per_pol.append((x_i, x_q, best, quad, v_i, v_q))
    tc, ts = test_phases(tests)
    for m in range(n_main):
        out = np.zeros((2, spc), dtype=complex)
        for pol in range(2):
            x_i, x_q, best, quad, _, _ = per_pol[pol]
            sl = slice(m * spc, (m + 1) * spc)
            b, q = best[sl], quad[sl]
            xi, xq = x_i[sl], x_q[sl]
            qi = np.select([q == 0, q == 1, q == 2, q == 3], [xi, xq, -xi, -xq])
            qq = np.select([q == 0, q == 1, q == 2, q == 3], [xq, -xi, -xq, xi])
            y_i = rnd_sat(qi * tc[b] + qq * ts[b], 10, 10)
            y_q = rnd_sat(qq * tc[b] - qi * ts[b], 10, 10)
            out[pol] = y_i + 1j * y_q
        _, _, best_x, quad_x, _, _ = per_pol[0]
        turn = (int(best_x[m * spc]) + tests * int(quad_x[m * spc]) - tests // 2) % (4 * tests)
        res = (turn << (16 - int(math.log2(4 * tests)))) & 0xFFFF
        lo = max(m - ahead, 0)
        susp = int(any(suspects[lo: m + ahead + 1]))
        main[m] = (out, beat_nums[m], susp, res)
    for m in range(n_dec):
        dd = np.zeros((2, grad), dtype=complex)
        ph = np.zeros((2, grad), dtype=complex)
        for pol in range(2):
            _, _, best, _, v_i, v_q = per_pol[pol]
            for j in range(grad):
                k = m * spc + j
                b = best[k]
                dd[pol, j] = v_i[k, b] + 1j * v_q[k, b]
                fc, fs = int(np.real(phasors[m][j])), int(np.imag(phasors[m][j]))
                re = rnd_sat(fc * int(tc[b]) + fs * int(ts[b]), 10, 12)
                im = rnd_sat(fs * int(tc[b]) - fc * int(ts[b]), 10, 12)
                ph[pol, j] = int(re) + 1j * int(im)
        dec[m] = (dd, ph, beat_nums[m])
    return main, dec, ahead, ahead_dec
