"""The CPR chapter's scale normalization, written from its section Scale normalization."""
import math

ONE = 4096
MAX = 16383
BLOCK_SYMBOLS = 1 << 14
DELAY = 16
POWER = {0: 32768, 1: 33499, 2: 34632, 3: 32768}


def rsqrt(i):
    m = 2 ** (i >> 7) * (1 + ((i & 127) + 0.5) / 128)
    return math.floor(65536 / math.sqrt(m) + 0.5)


def sqrt(i):
    m = 2 ** (i >> 7) * (1 + ((i & 127) + 0.5) / 128)
    return math.floor(32768 * math.sqrt(m) + 0.5)


def split(x):
    e = x.bit_length() - 1
    h = e & 1
    return 128 * h + ((x >> (e - 7)) & 127), (e - h) // 2


def gain(total, target):
    """Gain register from the block's power sum and the target, 1.0 = 4096."""
    if total == 0 or total.bit_length() - 1 < 18:
        return MAX
    i_s, j_s = split(total)
    i_t, j_t = split(target)
    k = 12 + j_s - j_t
    return min(MAX, (sqrt(i_t) * rsqrt(i_s) + (1 << (k - 1))) >> k)


def target(mod, sig_pow, noise_var, swap, pol, qam64=True):
    """T_p from cfg_mod, the DMP's 32-bit words (X in bits 15:0) and s_tb_swap."""
    if mod == 2 and not qam64:
        mod = 1
    half = pol ^ int(swap)
    sig = (sig_pow >> (16 * half)) & 0xFFFF
    var = (noise_var >> (16 * half)) & 0xFFFF
    return POWER[mod] + (2 * min(var, 16383) if sig else 0)


def multiply(x, a):
    """sat10((x a + 2048) >>> 12) of one part."""
    return max(-512, min(511, (int(x) * int(a) + 2048) >> 12))
