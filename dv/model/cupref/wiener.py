import numpy as np

from . import waveform as wf

TAPS = 8
POSITIONS = 25
NOISE = 10.0 ** (-25.0 / 10.0)

# Default sets: uniform power-delay profile [t1, t2) samples after the window start
PROFILES = {0: (16.0, 80.0), 1: (0.0, 512.0)}

# Comb halves split at DC, as entry ranges [lo, hi]
HALVES = ((0, 533), (534, wf.COMB_ENTRIES - 1))


def correlation(distance, t1, t2):
    """Frequency correlation at a distance in bins of a uniform profile over [t1, t2)."""
    distance = np.asarray(distance, dtype=float)
    return np.exp(-2j * np.pi * distance * (t1 + t2) / 8192.0) * np.sinc(distance * (t2 - t1) / 4096.0)


def position_taps(t1, t2):
    """coef[j][t] for the 25 positions j = a - 3w + 2."""
    tap = np.arange(TAPS)
    matrix = correlation(3.0 * (tap[:, None] - tap[None, :]), t1, t2) + NOISE * np.eye(TAPS)
    coef = np.empty((POSITIONS, TAPS), dtype=complex)
    for j in range(POSITIONS):
        coef[j] = np.linalg.solve(matrix.T, correlation(j - 2 - 3 * tap, t1, t2))
    return coef


def window(a):
    """First comb entry and position of the 8-entry window of active index a."""
    lo, hi = HALVES[0] if a < wf.ACTIVE_HALF else HALVES[1]
    first = min(max(a // 3 - 3, lo), hi - 7)
    return first, a - 3 * first + 2


def design(t1, t2):
    """Taps (3200, 8) and first comb entry (3200,) for every active index."""
    coef = position_taps(t1, t2)
    first = np.empty(wf.ACTIVE_BINS, dtype=np.int64)
    taps = np.empty((wf.ACTIVE_BINS, TAPS), dtype=complex)
    for a in range(wf.ACTIVE_BINS):
        first[a], j = window(a)
        taps[a] = coef[j]
    return taps, first


def default_sets():
    return {s: design(*profile) for s, profile in PROFILES.items()}


def interpolate(comb, taps, first):
    index = first[:, None] + np.arange(TAPS)[None, :]
    return np.sum(taps * comb[index], axis=1)
