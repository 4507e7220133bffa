import numpy as np

from . import waveform as wf

HALF = wf.FFT_N // 2
SPAN = wf.FFT_N
PLATEAU = wf.SYM_LEN - wf.FFT_N  # candidate arrivals on the plateau of one preamble
PEAK_REST = HALF - 3  # lags in the mean of the peak test
PAIR_STEP = 12
WINDOW_MAX = 1000
SHIFT_STEPS = 64  # bin-shift taps per subcarrier of CFO
SHIFT_RIDGE = 1e-3  # weight of the odd taps' power in their fit


class Config:
    """Acquisition registers, thresholds as their real values."""

    def __init__(self, window=0x3E8, ac_threshold=0x4CCD, peak_threshold=0x4000, agree_tol=0x10,
                 fp_threshold=0x1000):
        self.window = min(window & 0x3FF, WINDOW_MAX)
        self.ac_threshold = (ac_threshold & 0xFFFF) / 32768.0
        self.peak_threshold = (peak_threshold & 0xFFFF) / 256.0
        self.agree_tol = agree_tol & 0x3FF
        self.fp_threshold = (fp_threshold & 0xFFFF) / 65536.0

    @classmethod
    def from_regs(cls, regs):
        return cls(window=regs.get("ACQ_WINDOW", 0x3E8), ac_threshold=regs.get("ACQ_AC_THRESHOLD", 0x4CCD),
                   peak_threshold=regs.get("ACQ_PEAK_THRESHOLD", 0x4000),
                   agree_tol=regs.get("ACQ_AGREE_TOL", 0x10), fp_threshold=regs.get("ACQ_FP_THRESHOLD", 0x1000))


class Result:
    def __init__(self, **fields):
        self.__dict__.update(fields)

    def as_dict(self):
        return {k: (float(v) if isinstance(v, (np.floating, float)) else v) for k, v in self.__dict__.items()}


# AUTOCORRELATION
def autocorrelation(x, first, count):
    """P and R of the samples n = first + 4095 .. first + count + 4094 (indices into x).

    Entry i belongs to candidate arrival first + i: P sums
    r(m) * conj(r(m - 2048)) for m = n - 2047 .. n and R is half the energy
    of r(n - 4095) .. r(n).
    """
    seg = x[first:first + count + SPAN - 1]
    prod = seg[HALF:] * np.conj(seg[:-HALF])
    acc = np.concatenate([[0.0], np.cumsum(prod)])
    power = np.concatenate([[0.0], np.cumsum(np.abs(seg) ** 2)])
    c = np.arange(count)
    p = acc[c + HALF] - acc[c]
    r = (power[c + SPAN] - power[c]) / 2.0
    return p, r


def wrap_offset(value):
    """Value taken into [-2048/12, 2048/12) modulo the 12-bin slope's period."""
    period = wf.FFT_N / PAIR_STEP
    return float(np.mod(value + period / 2, period) - period / 2)


# BIN SHIFT
def dirichlet(f):
    """Sum of exp(j 2 pi f n / 4096) over n = 0 .. 4095."""
    f = np.asarray(f, dtype=float)
    s = np.sin(np.pi * f / wf.FFT_N)
    near = np.abs(s) < 1e-12
    safe = np.where(near, 1.0, s)
    return np.where(near, float(wf.FFT_N), np.exp(1j * np.pi * f * (wf.FFT_N - 1) / wf.FFT_N) * np.sin(np.pi * f) / safe)


def shift_step(cfo):
    """CFO in subcarriers rounded to the taps' grid, within +-1."""
    return float(np.clip(np.round(cfo * wf.FFT_N * SHIFT_STEPS), -SHIFT_STEPS, SHIFT_STEPS) / SHIFT_STEPS)


def shift_taps(e):
    """Taps on bins k - 1, k and k + 1 that take a CFO of e subcarriers out of the even bins.

    A 2,048-periodic window with CFO e has its lines at 2q + e. The taps make
    the even bin 2m hold line m alone, by least squares over every line, with
    the odd taps' power weighted by SHIFT_RIDGE.
    """
    offsets = np.arange(-1, 2)
    lines = np.arange(-HALF // 2, HALF // 2)
    rows = dirichlet(2 * lines[:, None] + e - offsets[None, :]) / wf.FFT_N
    ridge = np.sqrt(SHIFT_RIDGE) * np.diag([1.0, 0.0, 1.0])
    target = np.concatenate([(lines == 0).astype(complex), np.zeros(3)])
    return np.linalg.lstsq(np.vstack([rows, ridge]), target, rcond=None)[0]


def shift_bins(spectrum, cfo):
    """Natural-order spectrum with the CFO taken out of the even bins."""
    taps = shift_taps(shift_step(cfo))
    return sum(tap * np.roll(spectrum, -offset) for offset, tap in zip(range(-1, 2), taps))


# CHANNEL IMPULSE RESPONSE
def preamble_product(spectrum, root):
    """Y * conj(Z) on the preamble bins of a natural-order spectrum, zero elsewhere."""
    z = wf.zadoff_chu(root)
    product = np.zeros(wf.FFT_N, dtype=complex)
    bins = wf.bin_of_k(wf.PREAMBLE_K)
    product[bins] = spectrum[bins] * np.conj(z)
    return product


def cir_power(product):
    return np.abs(np.fft.ifft(product)[:HALF]) ** 2


def lag_offsets(backoff):
    """lambda(l), the lag relative to the reference B samples into the window."""
    return np.mod(np.arange(HALF) - backoff + HALF // 2, HALF) - HALF // 2


def cir_peak(product, backoff, cfg):
    """Peak lag, its neighbours' powers and the peak test on the 2,048-periodic CIR."""
    power = cir_power(product)
    offset = lag_offsets(backoff)
    inside = np.flatnonzero(np.abs(offset) <= cfg.window)
    peak = int(inside[np.argmax(power[inside])])
    below, top, above = (float(power[(peak + d) % HALF]) for d in (-1, 0, 1))
    rest = float(np.sum(power)) - below - top - above
    ok = top > 0 and top * PEAK_REST >= cfg.peak_threshold * rest
    ratio = top * PEAK_REST / rest if rest > 0 else np.inf
    return dict(lag=peak, offset=int(offset[peak]), below=below, top=top, above=above, ok=bool(ok),
                ratio=float(ratio))


def peak_fraction(below, top, above):
    """Three-point fraction on the powers, limited to +-1/2."""
    rise = above - below
    curvature = 2.0 * top - below - above
    if curvature <= abs(rise):
        return 0.5 * np.sign(rise)
    return rise / (2.0 * curvature)


def first_path(product, backoff, peak_lag, cfg):
    """Earliest tap above the threshold up to the peak, and its fractional lag."""
    power = cir_power(product)
    offset = lag_offsets(backoff)
    top = power[peak_lag]
    candidates = np.flatnonzero((np.abs(offset) <= cfg.window) & (offset <= offset[peak_lag]) &
                                (power >= cfg.fp_threshold * top))
    earliest = int(candidates[np.argmin(offset[candidates])])
    near = np.mod(earliest + np.arange(4), HALF)
    path = peak_lag if peak_lag in near else int(near[np.argmax(power[near])])
    fraction = peak_fraction(power[(path - 1) % HALF], power[path], power[(path + 1) % HALF])
    return dict(earliest=int(offset[earliest]), lag=path, offset=int(offset[path]), fraction=float(fraction),
                delay=float(offset[path] + fraction))


# PREAMBLE SLOPE
def slope_phase(product):
    """Phase in cycles of the product's slope over even bins 12 apart on one side of DC."""
    k = np.arange(2, wf.ACTIVE_HALF + 1 - PAIR_STEP, 2)
    upper = product[k + PAIR_STEP] * np.conj(product[k])
    lower = product[wf.bin_of_k(-k)] * np.conj(product[wf.bin_of_k(-k - PAIR_STEP)])
    return -np.angle(np.sum(upper) + np.sum(lower)) / (2 * np.pi)


# ATTEMPT
def attempt(x, predicted, spectrum, root, backoff, cfg, times=None):
    """One attempt on the preamble predicted to start at T = predicted.

    x holds the derotated samples, gap slots as zeros, and times their T in
    samples (the index when omitted). spectrum is the natural-order FFT of
    the preamble's window, which starts at symbol sample 512 - B. The CFO
    measured on the plateau is taken out of its bins before the product.
    """
    times = np.arange(x.size, dtype=float) if times is None else np.asarray(times, dtype=float)
    w = cfg.window

    # gate and best point
    candidate = times - (SPAN - 1)
    gate = np.flatnonzero(np.abs(candidate - predicted) <= w)
    gate = gate[gate >= SPAN - 1]
    if gate.size == 0:
        return None
    p, r = autocorrelation(x, gate[0] - (SPAN - 1), gate[-1] - gate[0] + 1)
    level = np.abs(p) ** 2
    best = int(np.argmax(level))
    ac_ok = r[best] > 0 and level[best] >= cfg.ac_threshold * r[best] ** 2
    ac_metric = level[best] / r[best] ** 2 if r[best] > 0 else 0.0
    cfo = float(np.angle(p[best]) / (2 * np.pi * HALF))
    c_star = int(np.floor(candidate[gate[0] + best] - predicted))

    # peak test
    product = preamble_product(shift_bins(spectrum, cfo), root)
    peak = cir_peak(product, backoff, cfg)

    # agreement
    lower = c_star - PLATEAU - cfg.agree_tol
    upper = c_star + cfg.agree_tol
    agree_ok = lower <= peak["offset"] <= upper
    agree_margin = min(peak["offset"] - lower, upper - peak["offset"])

    # first path, slope offset and result
    fraction = peak_fraction(peak["below"], peak["top"], peak["above"])
    path = first_path(product, backoff, peak["lag"], cfg)
    slope = slope_phase(product) * wf.FFT_N / PAIR_STEP
    offset = wrap_offset(slope - backoff - path["delay"])
    return Result(ok=bool(ac_ok and peak["ok"] and agree_ok), ac_ok=bool(ac_ok), peak_ok=peak["ok"],
                  agree_ok=bool(agree_ok), ac_metric=float(ac_metric), cfo=cfo, plateau=c_star,
                  agree_margin=int(agree_margin), peak=peak["offset"], peak_fine=peak["offset"] + float(fraction),
                  peak_over_mean=peak["ratio"], timing=path["delay"], offset=offset, earliest=path["earliest"],
                  predicted=float(predicted))
