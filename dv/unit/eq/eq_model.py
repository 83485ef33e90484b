"""Channel, bit-exact MEQ model and least-squares bound for the MEQ/MUP testbench."""
import numpy as np

NTAP = 15
HIST = 23
GRID = {0: 128, 1: 57, 2: 28}
ORDER = {0: 2, 1: 4, 2: 8}
NAMES = {"qpsk": 0, "16qam": 1, "64qam": 2}


def rrc(beta, sps, span):
    t = np.arange(-span * sps, span * sps + 1) / sps
    h = np.zeros_like(t)
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(ti) - 1 / (4 * beta)) < 1e-9:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * ti * (1 - beta)) + 4 * beta * ti * np.cos(np.pi * ti * (1 + beta))) / (
                np.pi * ti * (1 - (4 * beta * ti) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


def levels(mod, rng, n):
    m = ORDER[mod]
    return 2 * rng.integers(0, m, size=n) - (m - 1)


def channel(mod, nsym, snr_db, dgd, sop_rate, seed):
    """Two-polarization 2-sps signal through DGD and a rotating SOP, plus AWGN.

    Returns the transmitted symbols at the constellation scale (2 x nsym
    complex) and the received integer samples (2 x 2nsym complex), scaled to an
    RMS of 64 per dimension and clipped to 10 bits.
    """
    rng = np.random.default_rng(seed)
    d = GRID[mod]
    sym = np.array([(levels(mod, rng, nsym) + 1j * levels(mod, rng, nsym)) * d for _ in range(2)])
    pulse = rrc(0.2, 2, 16)
    up = np.zeros((2, 2 * nsym), complex)
    up[:, ::2] = sym
    sig = np.array([np.convolve(up[p], pulse)[len(pulse) // 2:len(pulse) // 2 + 2 * nsym] for p in range(2)])

    # fixed input rotation, DGD, then a slowly rotating output rotation
    a = 0.35
    u1 = np.array([[np.cos(a), -np.sin(a)], [np.sin(a), np.cos(a)]])
    sig = u1 @ sig
    f = np.fft.fftfreq(2 * nsym, d=0.5)
    spec = np.fft.fft(sig, axis=1)
    spec[0] *= np.exp(-1j * np.pi * f * dgd)
    spec[1] *= np.exp(1j * np.pi * f * dgd)
    sig = np.fft.ifft(spec, axis=1)
    theta = 0.1 + sop_rate * np.arange(2 * nsym) / 2
    c, s = np.cos(theta), np.sin(theta)
    sig = np.array([c * sig[0] - s * sig[1], s * sig[0] + c * sig[1]])

    es = np.mean(np.abs(sym) ** 2)
    sigma2 = es / 10 ** (snr_db / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(sig.shape) + 1j * rng.standard_normal(sig.shape))
    # white at 2 sps with the pulse at unit energy, so Es/N0 is the SNR after matched filtering
    sig = sig + noise
    scale = 64 / np.sqrt(np.mean(np.abs(sig) ** 2) / 2)
    rx = np.clip(np.round(sig.real * scale), -512, 511) + 1j * np.clip(np.round(sig.imag * scale), -512, 511)
    return sym, rx.astype(complex)


def rnd_sat(value, shift, width):
    half = (1 << (shift - 1)) if shift > 0 else 0
    out = (value + half) >> shift
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(out, lo, hi)


def meq_beats(rx, taps, offset, spc):
    """Bit-exact MEQ output for fixed taps. rx: 2 x nsamp int complex,
    taps: 4 x 15 complex int. Returns 2 x (nbeats_out*P) complex outputs and
    the windows of every output beat."""
    nbeat = rx.shape[1] // (2 * spc)
    hbeats = -(-HIST // (2 * spc))
    ri = rx.real.astype(np.int64)
    rq = rx.imag.astype(np.int64)
    outs = []
    o = max(-2, min(2, offset))
    for b in range(hbeats, nbeat):
        base = b * 2 * spc + 2 * o - 19
        beat = np.zeros((2, spc), complex)
        for p in range(2):
            acc_i = np.zeros(spc, np.int64)
            acc_q = np.zeros(spc, np.int64)
            for q in range(2):
                f = 2 * p + q
                for k in range(NTAP):
                    idx = base + 2 * np.arange(spc) + k
                    ti, tq = int(taps[f, k].real), int(taps[f, k].imag)
                    acc_i += ti * ri[q, idx] - tq * rq[q, idx]
                    acc_q += ti * rq[q, idx] + tq * ri[q, idx]
            beat[p] = rnd_sat(acc_i, 9, 10) + 1j * rnd_sat(acc_q, 9, 10)
        outs.append(beat)
    return np.concatenate(outs, axis=1)


def wiener_snr(rx, sym, mod, first, count, base_delay):
    """SNR of the least-squares 2x2 15-tap equalizer in floating point for the
    given received samples, fitted and scored over the same symbols. Output
    symbol n uses samples 2n - 12 + k - 7 (k = 0..14), as in the MEQ with
    offset 0, and is compared with the symbol of the best polarization and
    delay near base_delay."""
    res = []
    n = np.arange(first, first + count)
    cols = []
    for q in range(2):
        for k in range(NTAP):
            cols.append(rx[q, 2 * n - 19 + k])
    a = np.array(cols).T
    gram = a.conj().T @ a
    for p in range(2):
        best = None
        for q in range(2):
            for delay in range(base_delay - 6, base_delay + 7):
                ref = sym[q, n - delay]
                h = np.linalg.solve(gram, a.conj().T @ ref)
                err = np.mean(np.abs(a @ h - ref) ** 2)
                snr = 10 * np.log10(np.mean(np.abs(ref) ** 2) / err)
                if best is None or snr > best[0]:
                    best = (snr, q, delay)
        res.append(best)
    return res


# convergence flag of the MUP, clock by clock

ST_EQ_CMA, ST_FO_COARSE, ST_EQ_RDE, ST_FRAME, ST_EQ_DD, ST_LOCKED = 4, 5, 6, 7, 8, 9
ALG_HOLD, ALG_CMA, ALG_RDE, ALG_DD = 0, 1, 2, 3
RINGS = {0: [2], 1: [2, 10, 18], 2: [2, 10, 18, 26, 34, 50, 58, 74, 98]}
CONV_THRESHOLD = {ALG_CMA: {0: 3580, 1: 5030, 2: 5500}, ALG_RDE: {1: 1440, 2: 600},
                  ALG_DD: {0: 830, 1: 370, 2: 185}}
CMA_RADIUS = {0: 32768, 1: 42887, 2: 45472}
CONV_COUNT = 64


def algorithm(state, mod):
    qam = mod in (1, 2)
    if state in (ST_EQ_CMA, ST_FO_COARSE):
        return ALG_CMA
    if state in (ST_EQ_RDE, ST_FRAME):
        return ALG_RDE if qam else ALG_CMA
    if state in (ST_EQ_DD, ST_LOCKED):
        return ALG_DD
    return ALG_HOLD


def ones(v, bits):
    """Ones' complement magnitude, saturated to `bits` bits."""
    m = v if v >= 0 else -v - 1
    return min(m, (1 << bits) - 1)


def dispersion(y, mod, alg):
    """Distance of |y|^2 to the CMA radius or, for RDE, the nearest ring, in
    units of 64, as the flag sees it."""
    s = int(y.real) ** 2 + int(y.imag) ** 2
    if alg == ALG_RDE:
        d = GRID[mod]
        rings = [r * d * d for r in RINGS[mod]]
        radius = rings[0]
        for i in range(1, len(rings)):
            if s >= (rings[i - 1] + rings[i]) // 2:
                radius = rings[i]
    else:
        radius = CMA_RADIUS.get(mod, CMA_RADIUS[0])
    r = max(-8192, min(8191, (radius + 32 - s) >> 6))
    return ones(r, 11)


def slicer(v, mod):
    d = GRID.get(mod, GRID[0])
    m = ORDER.get(mod, ORDER[0])
    idx = int(np.floor(v / (2.0 * d) + m / 2.0))
    idx = max(0, min(m - 1, idx))
    return (2 * idx - (m - 1)) * d


def conv_flag(trace, outputs, mod, spc):
    """Expected eq_conv per traced clock. trace rows: cycle, reset done,
    restart, seq_state, sym valid, decision valid, decision beat. outputs maps
    the clock of a MEQ output beat to (beat, 2 x P symbols). Decisions are the
    ideal slicer of the stored output with a unit phasor."""
    s = min(spc, 16)
    log_s = s.bit_length() - 1
    store = {}
    metric, last_alg, change_reg, count = 0, ALG_HOLD, False, 0
    prev_state, prev_alg = None, None
    blind_pending = {}
    pend = {}
    expect = []
    for row in trace:
        cycle, ready, restart, state, sym_valid, dec_valid, dec_beat = row[:7]
        alg = algorithm(state, mod)
        clear = (not ready) or restart
        conv_clear = clear or prev_state is None or state != prev_state or alg != prev_alg
        prev_state, prev_alg = state, alg

        # store and launches
        dd_in = dec_valid and alg == ALG_DD and not clear
        if clear:
            store = {}
            blind_pending = {}
            pend = {}
        if dd_in:
            hit = store.get(dec_beat % 32)
            if hit is not None and hit[0] == dec_beat:
                y = hit[1]
                total = 0
                for p in range(2):
                    for n in range(s):
                        for part in (y[p, n].real, y[p, n].imag):
                            e = max(-2048, min(2047, slicer(part, mod) - int(part)))
                            total += ones(e, 11)
                pend[cycle + 2 + 4] = (ALG_DD, total)
        blind = blind_pending.pop(cycle, None)
        if blind is not None and not dd_in:
            pend[cycle + 2 + 4] = blind
        if sym_valid and not clear and cycle in outputs:
            beat, y = outputs[cycle]
            store[beat % 32] = (beat, y)
            if alg in (ALG_CMA, ALG_RDE):
                total = 2 * sum(dispersion(y[p, n], mod, alg) for p in range(2) for n in range(s))
                blind_pending[cycle + 3] = (alg, total)

        # count at E+5 uses the metric written at E+4
        expect.append(count == CONV_COUNT)
        upd_count = pend.pop(("count", cycle), None)
        upd_metric = pend.pop(cycle, None)
        if conv_clear:
            new_count = 0
        elif upd_count is not None:
            base = 0 if change_reg else count
            if metric >= CONV_THRESHOLD[upd_count][mod if mod in (1, 2) else 0]:
                new_count = 0
            else:
                new_count = min(base + 1, CONV_COUNT)
        else:
            new_count = count
        if conv_clear:
            metric, last_alg, change_reg = 0, ALG_HOLD, False
        elif upd_metric is not None:
            ualg, total = upd_metric
            change = ualg != last_alg
            metric = (total >> (log_s - 2)) if change else metric - (metric >> 4) + (total >> (log_s + 2))
            last_alg, change_reg = ualg, change
            pend[("count", cycle + 1)] = ualg
        count = new_count
    return expect
