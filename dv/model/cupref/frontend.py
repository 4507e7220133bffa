import numpy as np

from . import waveform as wf

# Windowed-sinc interpolator standing in for an ideal one
HALF_TAPS = 32
KAISER_BETA = 9.0


# Farrow branch filters of the resampler note, 2^-16 units, taps x[n - 3 + j]
FARROW = np.array([
    [76, -181, 267, 65360, -63, 196, -152, 68],
    [-8821, 23925, -62127, -740, 66648, -32341, 16854, -7139],
    [10481, -30908, 91699, -128142, 62234, 2769, -9871, 5479],
    [-1667, 7012, -29643, 63459, -63459, 29643, -7012, 1667],
]) / 65536.0


def derotate(samples, fcw):
    """Multiply by exp(-j*2*pi*phase), the phase integrating fcw (cycles per sample) per sample."""
    phase = np.concatenate([[0.0], np.cumsum(fcw[:-1])])
    phase = np.mod(phase, 1.0)
    return samples * np.exp(-2j * np.pi * phase)


def interpolate(samples, position, method="ideal"):
    """Samples at fractional indices; NaN where the kernel leaves the record."""
    if method == "farrow":
        return farrow(samples, position)

    # SciPy is loaded here only, because its import took a second of every check that never reads it
    from scipy import special

    position = np.asarray(position, dtype=float)
    finite = np.isfinite(position)
    base = np.floor(np.where(finite, position, -1.0e9)).astype(np.int64)
    mu = position - base
    taps = np.arange(-HALF_TAPS + 1, HALF_TAPS + 1)
    out = np.full(position.shape, np.nan + 0j)
    inside = (base + taps[0] >= 0) & (base + taps[-1] < samples.size)
    if not np.any(inside):
        return out
    b = base[inside]

    # One kernel row per distinct fraction, which a record with a constant delay repeats at every sample
    fractions, row = np.unique(mu[inside], return_inverse=True)
    t = taps[None, :] - fractions[:, None]
    window = special.i0(KAISER_BETA * np.sqrt(np.clip(1.0 - (t / HALF_TAPS) ** 2, 0.0, None)))
    kernel = (np.sinc(t) * window / special.i0(KAISER_BETA))[row.ravel()]
    out[inside] = np.sum(samples[b[:, None] + taps[None, :]] * kernel, axis=1)
    return out


def farrow(samples, position):
    """Cubic Farrow sum in floating point with the resampler's table."""
    position = np.asarray(position, dtype=float)
    finite = np.isfinite(position)
    base = np.floor(np.where(finite, position, -1.0e9)).astype(np.int64)
    mu = position - base
    taps = np.arange(-3, 5)
    out = np.full(position.shape, np.nan + 0j)
    inside = finite & (base - 3 >= 0) & (base + 4 < samples.size)
    x = samples[base[inside][:, None] + taps[None, :]]
    branch = x @ FARROW.T
    m = mu[inside][:, None] ** np.arange(4)[None, :]
    out[inside] = np.sum(branch * m, axis=1)
    return out


def rx_position(m, tx_epoch, delay_fn, extra_delay=None, times=None):
    """RX time (samples) of TX sample m, T_rx = tx_epoch + m + d(T_rx), d taken at RX time.

    With times (the slot times of a record) the TX position of every slot is
    inverted by interpolation, otherwise by fixed-point iteration.
    """
    if times is not None:
        return Mapping(tx_epoch, delay_fn, times)(m, extra_delay)
    m = np.asarray(m, dtype=float)
    extra = 0.0 if extra_delay is None else extra_delay(m)
    t = tx_epoch + m
    for _ in range(4):
        t = tx_epoch + m + delay_fn(t) + extra
    return t


class Mapping:
    """rx_position on the slot times of a record, with the TX position of every slot found once."""

    def __init__(self, tx_epoch, delay_fn, times):
        tx_pos = times - tx_epoch - delay_fn(times)
        known = np.isfinite(tx_pos)
        self.tx_pos = tx_pos[known]
        self.times = times[known]

    def __call__(self, m, extra_delay=None):
        m = np.asarray(m, dtype=float)
        extra = 0.0 if extra_delay is None else extra_delay(m)
        t = np.interp(m, self.tx_pos, self.times, left=np.nan, right=np.nan)
        return t + extra


def window_indices(frame, symbol, backoff):
    """TX sample indices of the FFT window of one symbol."""
    first = frame * wf.FRAME_LEN + symbol * wf.SYM_LEN + wf.CP_LEN - backoff
    return first + np.arange(wf.FFT_N)
