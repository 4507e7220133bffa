import numpy as np

from . import waveform as wf

HALF = wf.FFT_N // 2
SPAN = wf.FFT_N
PLATEAU = wf.SYM_LEN - wf.FFT_N  # candidate arrivals with a full plateau, plus one
LEVEL_SPAN = 100  # candidates either side of the best one that set the plateau level
PEAK_GUARD = 2  # lags either side of the CIR peak left out of the mean
RAMP = HALF + PLATEAU  # candidates either side of the gate that the edge search may need
MODEL_AGREE_TOL = 64  # samples, the closed-loop model's own agreement limit


class Config:
    """Acquisition registers in their register units."""

    def __init__(self, window=1000, ac_threshold=0x4CCD, peak_threshold=0x1000, agree_tol=16,
                 pair_step=12):
        self.window = min(window & 0x3FF, 1000)
        self.ac_threshold = (ac_threshold & 0xFFFF) / 32768.0
        self.peak_threshold = (peak_threshold & 0xFFFF) / 256.0
        self.agree_tol = agree_tol & 0x3FF
        self.pair_step = pair_step

    @classmethod
    def from_regs(cls, regs):
        return cls(window=regs.get("ACQ_WINDOW", 0x3E8), ac_threshold=regs.get("ACQ_AC_THRESHOLD", 0x4CCD),
                   peak_threshold=regs.get("ACQ_PEAK_THRESHOLD", 0x1000),
                   agree_tol=regs.get("ACQ_AGREE_TOL", 0x10))


class Result:
    def __init__(self, **fields):
        self.__dict__.update(fields)

    def as_dict(self):
        return {k: (float(v) if isinstance(v, (np.floating, float)) else v) for k, v in self.__dict__.items()}


# AUTOCORRELATION
def autocorrelation(x, first, count):
    """P and R of candidate arrivals first .. first + count - 1 (indices into x).

    The metric of candidate c covers x[c] .. x[c + 4095], so P(c) sums
    x[i] * conj(x[i - 2048]) for i = c + 2048 .. c + 4095 and R(c) is half the
    energy of all 4,096 samples.
    """
    seg = x[first:first + count + SPAN - 1]
    prod = seg[HALF:] * np.conj(seg[:-HALF])
    acc = np.concatenate([[0.0], np.cumsum(prod)])
    power = np.concatenate([[0.0], np.cumsum(np.abs(seg) ** 2)])
    c = np.arange(count)
    p = acc[c + HALF] - acc[c]
    r = (power[c + SPAN] - power[c]) / 2.0
    return p, r


def plateau_start(along, best):
    """Arrival implied by the plateau of P around index best.

    P counts matched sample pairs, so its trapezoid is symmetric about the
    plateau centre, 256 candidates after the arrival. The centre is the
    centroid of the part above half the plateau level. Noise moves it by
    about 20 samples at 10 dB, because the noise of P is a sliding sum.
    """
    level = np.median(along[max(best - LEVEL_SPAN, 0):best + LEVEL_SPAN + 1])
    lo = best
    while lo > 0 and along[lo - 1] >= level / 2:
        lo -= 1
    hi = best
    while hi < along.size - 1 and along[hi + 1] >= level / 2:
        hi += 1
    weight = np.clip(along[lo:hi + 1] - level / 2, 0.0, None)
    if np.sum(weight) <= 0:
        return float(best)
    return float(np.sum(weight * np.arange(lo, hi + 1)) / np.sum(weight)) - PLATEAU / 2.0


# CHANNEL IMPULSE RESPONSE
def cir(y_active, root):
    """Inverse FFT of Y * conj(Z) on the preamble bins; lag n holds the response at delay n."""
    x0 = wf.preamble_grid(root)
    spectrum = np.zeros(wf.FFT_N, dtype=complex)
    bins = wf.ACTIVE_BIN[wf.PREAMBLE_A]
    spectrum[bins] = y_active[wf.PREAMBLE_A] * np.conj(x0[wf.PREAMBLE_A])
    return np.fft.ifft(spectrum)


def peak_search(h, window):
    """Largest |h| among lags -W .. W, with its parabolic fraction and peak over mean power."""
    lags = np.arange(-window, window + 1)
    mag = np.abs(h[np.mod(lags, wf.FFT_N)])
    best = int(np.argmax(mag))
    lag = int(lags[best])
    left, mid, right = (np.abs(h[np.mod(lag + d, wf.FFT_N)]) for d in (-1, 0, 1))
    denominator = left - 2.0 * mid + right
    fraction = 0.5 * (left - right) / denominator if denominator < 0 else 0.0

    # the CIR repeats every 2,048 lags, so the mean is over one period
    period = np.abs(h[:HALF]) ** 2
    keep = np.ones(HALF, dtype=bool)
    keep[np.mod(lag + np.arange(-PEAK_GUARD, PEAK_GUARD + 1), HALF)] = False
    mean = np.mean(period[keep])
    ratio = mid ** 2 / mean if mean > 0 else np.inf
    return lag, lag + fraction, ratio


def centroid_offset(y_active, root, peak, pair_step=12):
    """Power-centroid delay from the slope over preamble bins pair_step apart, resolved by the peak."""
    x0 = wf.preamble_grid(root)
    hp = np.zeros(wf.ACTIVE_BINS, dtype=complex)
    hp[wf.PREAMBLE_A] = y_active[wf.PREAMBLE_A] * np.conj(x0[wf.PREAMBLE_A]) / 2.0
    k = wf.PREAMBLE_K
    upper = np.searchsorted(k, k + pair_step)
    same_side = (upper < k.size) & (np.sign(k) == np.sign(k[np.minimum(upper, k.size - 1)]))
    same_side &= k[np.minimum(upper, k.size - 1)] == k + pair_step
    a = wf.PREAMBLE_A[same_side]
    b = wf.PREAMBLE_A[upper[same_side]]
    s = np.sum(hp[b] * np.conj(hp[a]))
    period = wf.FFT_N / pair_step
    raw = -np.angle(s) * period / (2 * np.pi)
    return raw + period * np.round((peak - raw) / period)


# ATTEMPT
def attempt(x, predicted, preamble_window, root, cfg):
    """One acquisition attempt.

    x: derotated samples indexed by slot; predicted: slot (fractional) of the
    predicted preamble arrival; preamble_window: FFT of the TX window
    [512, 4608) of the preamble at the predicted timing, natural bin order.
    """
    w = cfg.window
    gate_first = int(np.floor(predicted)) - w
    first = gate_first - RAMP
    count = 2 * w + 1 + 2 * RAMP
    if first < 0 or first + count + SPAN - 1 > x.size:
        return None
    p, r = autocorrelation(x, first, count)
    level = np.abs(p) / np.where(r > 0, r, np.inf)
    gate = slice(RAMP, RAMP + 2 * w + 1)
    metric = level[gate] ** 2
    best = RAMP + int(np.argmax(metric))
    ac_metric = float(level[best] ** 2)
    ac_ok = ac_metric >= cfg.ac_threshold
    cfo = float(np.angle(p[best]) / (2 * np.pi * HALF))
    # project on the plateau's phase, so that noise adds no bias to the edges
    along = np.real(p * np.exp(-1j * np.angle(p[best])))
    plateau = first + plateau_start(along, best) - predicted

    y = preamble_window[wf.ACTIVE_BIN]
    h = cir(y, root)
    lag, fine_lag, ratio = peak_search(h, w)
    peak_ok = ratio >= cfg.peak_threshold
    agree_ok = abs(lag - plateau) <= cfg.agree_tol
    timing = centroid_offset(y, root, fine_lag, cfg.pair_step)
    return Result(ok=bool(ac_ok and peak_ok and agree_ok), ac_ok=bool(ac_ok), peak_ok=bool(peak_ok),
                  agree_ok=bool(agree_ok), ac_metric=ac_metric, cfo=cfo, plateau=float(plateau),
                  peak=int(lag), peak_fine=float(fine_lag), peak_over_mean=float(ratio),
                  timing=float(timing), predicted=float(predicted))
