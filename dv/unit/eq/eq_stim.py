"""Channel and least-squares bound for the MEQ/MUP testbench."""
import numpy as np

NTAP = 15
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


def shaped(mod, nsym, rng):
    """Symbols at the constellation scale and the root-raised-cosine pulse."""
    d = GRID[mod]
    sym = np.array([(levels(mod, rng, nsym) + 1j * levels(mod, rng, nsym)) * d for _ in range(2)])
    return sym, rrc(0.2, 2, 16)


def finish(sig, sym, snr_db, rng):
    """AWGN at the SNR of the symbols, scaled to an RMS of 64 per dimension, 10-bit integers."""
    es = np.mean(np.abs(sym) ** 2)
    sigma2 = es / 10 ** (snr_db / 10)
    sig = sig + np.sqrt(sigma2 / 2) * (rng.standard_normal(sig.shape) + 1j * rng.standard_normal(sig.shape))
    scale = 64 / np.sqrt(np.mean(np.abs(sig) ** 2) / 2)
    rx = np.clip(np.round(sig.real * scale), -512, 511) + 1j * np.clip(np.round(sig.imag * scale), -512, 511)
    return rx.astype(complex)


def pdl_channel(mod, nsym, snr_db, pdl_db, seed, delay=0.0):
    """Loss of pdl_db on transmitted polarization Y, then a 45-degree rotation onto the receiver's axes. Both
    received polarizations then hold more of X than of Y, so two blind rows started on the centre spike are
    both drawn towards X. Both polarizations are delayed by delay symbols, which moves the tap centroid
    off the centre tap by twice as many taps."""
    rng = np.random.default_rng(seed)
    sym, pulse = shaped(mod, nsym, rng)
    up = np.zeros((2, 2 * nsym), complex)
    up[:, ::2] = sym
    sig = np.array([np.convolve(up[p], pulse)[len(pulse) // 2:len(pulse) // 2 + 2 * nsym] for p in range(2)])
    if delay:
        f = np.fft.fftfreq(2 * nsym, d=0.5)
        sig = np.fft.ifft(np.fft.fft(sig, axis=1) * np.exp(-2j * np.pi * f * delay), axis=1)
    sig[1] *= 10 ** (-pdl_db / 20)
    a = np.pi / 4
    sig = np.array([[np.cos(a), -np.sin(a)], [np.sin(a), np.cos(a)]]) @ sig
    return sym, finish(sig, sym, snr_db, rng)


def drift_channel(mod, nsym, snr_db, delay, dgd, seed, theta=0.3):
    """Both polarizations delayed by delay(t) symbols and split by dgd(t) symbols (X early, Y late) on axes
    rotated by theta, with t the symbol time of each sample. The pulse is evaluated at every sample instant,
    so the delay can change continuously."""
    rng = np.random.default_rng(seed)
    sym, _ = shaped(mod, nsym, rng)
    t = np.arange(2 * nsym) / 2.0
    tau = delay(t)
    half = dgd(t) / 2
    span = 16
    out = np.zeros((2, 2 * nsym), complex)
    for p, sign in ((0, -1), (1, 1)):
        instant = t - tau - sign * half
        base = np.floor(instant).astype(int)
        for m in range(-span, span + 1):
            n = base - m
            ok = (n >= 0) & (n < nsym)
            x = instant - n
            out[p, ok] += sym[p, n[ok]] * rrc_at(0.2, x[ok])
    # the pulse has unit energy per symbol, so at two samples per symbol it carries twice the
    # per-sample power of the pulse in channel(); halve it to keep the same SNR convention
    out /= np.sqrt(2)
    c, s = np.cos(theta), np.sin(theta)
    sig = np.array([c * out[0] - s * out[1], s * out[0] + c * out[1]])
    return sym, finish(sig, sym, snr_db, rng)


def rrc_at(beta, x):
    """Root-raised-cosine pulse of unit symbol period at times x (symbols)."""
    x = np.asarray(x, float)
    h = np.empty_like(x)
    zero = np.abs(x) < 1e-9
    edge = np.abs(np.abs(x) - 1 / (4 * beta)) < 1e-9
    rest = ~zero & ~edge
    h[zero] = 1 - beta + 4 * beta / np.pi
    h[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                   + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    xr = x[rest]
    h[rest] = (np.sin(np.pi * xr * (1 - beta)) + 4 * beta * xr * np.cos(np.pi * xr * (1 + beta))) / (
        np.pi * xr * (1 - (4 * beta * xr) ** 2))
    return h
