import numpy as np

from . import waveform as wf

TAPS = 8

# Design used until the channel estimator note fixes its own rule: uniform
# power-delay profile of SPREAD samples centred on the backoff, at SNR_DB.
DEFAULT_SPREAD = 256.0
DEFAULT_SNR_DB = 30.0


def comb_k():
    return wf.ACTIVE_K[wf.COMB_A]


def correlation(dk, centre, spread):
    """Frequency correlation of a uniform delay profile over centre +- spread/2."""
    dk = np.asarray(dk, dtype=float)
    return np.exp(-2j * np.pi * dk * centre / wf.FFT_N) * np.sinc(dk * spread / wf.FFT_N)


def window_start(a):
    """First of the TAPS comb entries nearest to active index a, clipped at the band edges."""
    centre = a // 3
    first = centre - TAPS // 2 + 1 if a % 3 else centre - TAPS // 2
    return int(np.clip(first, 0, wf.COMB_ENTRIES - TAPS))


def design(centre, spread, snr_db):
    """Taps (3200, TAPS) and first comb entry (3200,) for every active index."""
    k_comb = comb_k()
    noise = 10.0 ** (-snr_db / 10.0)
    first = np.array([window_start(a) for a in range(wf.ACTIVE_BINS)])
    taps = np.zeros((wf.ACTIVE_BINS, TAPS), dtype=complex)
    for a in range(wf.ACTIVE_BINS):
        kk = k_comb[first[a]:first[a] + TAPS]
        r_pp = correlation(kk[:, None] - kk[None, :], centre, spread) + noise * np.eye(TAPS)
        r_hp = correlation(wf.ACTIVE_K[a] - kk, centre, spread)
        # w^T p estimates h, so w = R_pp^-T r_hp (R_pp is Hermitian)
        taps[a] = np.linalg.solve(r_pp.T, r_hp)
    return taps, first


def interpolate(comb, taps, first):
    index = first[:, None] + np.arange(TAPS)[None, :]
    return np.sum(taps * comb[index], axis=1)
