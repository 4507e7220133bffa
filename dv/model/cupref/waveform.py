import numpy as np

FFT_N = 4096
CP_LEN = 512
SYM_LEN = 4608
SYMS_PER_FRAME = 128
DATA_SYMS = 127
FRAME_LEN = SYMS_PER_FRAME * SYM_LEN
ACTIVE_HALF = 1600
ACTIVE_BINS = 3200
ZC_LEN = 1601
PILOT_SPACING = 12
PILOT_SHIFT = 3
PILOT_PHASES = 4
COMB_ENTRIES = 1067
BACKOFF_DEFAULT = 32
PILOT_AMP = 4.0 / 3.0
PREAMBLE_AMP = np.sqrt(2.0)
TX_SCALE = 1.0 / 64.0

MODULATIONS = ("qpsk", "16qam", "64qam", "256qam")
BITS_PER_BIN = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}
MOD_CODE = {name: code for code, name in enumerate(MODULATIONS)}

# ACTIVE SUBCARRIERS
ACTIVE_K = np.concatenate([np.arange(-ACTIVE_HALF, 0), np.arange(1, ACTIVE_HALF + 1)])


def bin_of_k(k):
    return np.mod(k, FFT_N)


def k_of_bin(n):
    n = np.asarray(n)
    return np.where(n < FFT_N // 2, n, n - FFT_N)


def active_of_k(k):
    k = np.asarray(k)
    return np.where(k < 0, k + 1600, k + 1599)


ACTIVE_BIN = bin_of_k(ACTIVE_K)


def active_of_bin(n):
    """Active index of FFT bin n, -1 for a null bin."""
    k = k_of_bin(n)
    a = active_of_k(k)
    null = (k == 0) | (np.abs(k) > ACTIVE_HALF)
    return np.where(null, -1, a)


# PRBS
def prbs(length):
    w = np.zeros(length, dtype=np.uint8)
    w[:11] = 1
    for n in range(11, length):
        w[n] = w[n - 9] ^ w[n - 11]
    return w


PRBS_W = prbs(ACTIVE_BINS)
PILOT_VALUE = PILOT_AMP * (1.0 - 2.0 * PRBS_W.astype(float))


# PREAMBLE
def zadoff_chu(root):
    m = np.arange(ZC_LEN - 1, dtype=np.int64)
    # reduce the exponent before the float multiply to keep it exact
    e = np.mod(root * m * (m + 1), 2 * ZC_LEN)
    return np.exp(-1j * np.pi * e / ZC_LEN)


PREAMBLE_K = np.concatenate([np.arange(-1600, 0, 2), np.arange(2, 1601, 2)])
PREAMBLE_A = active_of_k(PREAMBLE_K)


def preamble_grid(root):
    """X_0 on the active indices."""
    x = np.zeros(ACTIVE_BINS, dtype=complex)
    x[PREAMBLE_A] = PREAMBLE_AMP * zadoff_chu(root)
    return x


# PILOTS AND DATA BINS
def pilot_phase(symbol):
    return (symbol - 1) % PILOT_PHASES


ACTIVE_A = np.arange(ACTIVE_BINS)
PILOT_SETS = [ACTIVE_A[ACTIVE_A % PILOT_SPACING == PILOT_SHIFT * p] for p in range(PILOT_PHASES)]
DATA_SETS = [ACTIVE_A[ACTIVE_A % PILOT_SPACING != PILOT_SHIFT * p] for p in range(PILOT_PHASES)]
COMB_A = np.arange(COMB_ENTRIES) * 3


def pilots(symbol):
    return PILOT_SETS[pilot_phase(symbol)]


def data_bins(symbol):
    return DATA_SETS[pilot_phase(symbol)]


# CONSTELLATIONS
POWER_NORM = {"qpsk": 2.0, "16qam": 10.0, "64qam": 42.0, "256qam": 170.0}


def _axis(signs):
    """s0 * (2^(L-1) - s1 * (2^(L-2) - .. s_(L-2) * (2 - s_(L-1))))."""
    levels = signs.shape[-1]
    if levels == 1:
        return signs[..., 0]
    inner = 2.0 - signs[..., levels - 1]
    for i in range(levels - 2, 0, -1):
        inner = (1 << (levels - i)) - signs[..., i] * inner
    return signs[..., 0] * inner


def modulate(bits, modulation):
    """bits (..., q) of 0/1 with b_0 first, unit average power."""
    signs = 1.0 - 2.0 * np.asarray(bits, dtype=float)
    value = _axis(signs[..., 0::2]) + 1j * _axis(signs[..., 1::2])
    return value / np.sqrt(POWER_NORM[modulation])


def constellation(modulation):
    """Every point and its bits, in the order of the bit pattern's integer value (b_0 as LSB)."""
    q = BITS_PER_BIN[modulation]
    index = np.arange(1 << q)
    bits = (index[:, None] >> np.arange(q)[None, :]) & 1
    return modulate(bits, modulation), bits.astype(np.uint8)


# TIMING
def frame_symbol_sample(m):
    m = np.asarray(m)
    return m // FRAME_LEN, (m % FRAME_LEN) // SYM_LEN, m % SYM_LEN
