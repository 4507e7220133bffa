import numpy as np

AC_LAG = 2048
AC_SPAN = 4095
PLATEAU_LEN = 512
LAGS = 2048


class Config:
    def __init__(self, window=1000, ac_threshold=0x4CCD, peak_threshold=0x1000, agree_tol=16):
        self.window = min(window, 1000)
        self.ac_threshold = ac_threshold / 32768.0
        self.peak_threshold = peak_threshold / 256.0
        self.agree_tol = agree_tol


def wrap_lag(value):
    return (value + LAGS / 2) % LAGS - LAGS / 2


def autocorrelation(samples, times, predicted, cfg):
    """Best gated point of the lag-2,048 autocorrelation.

    samples: complex samples (valid slots, gap slots as zeros), times: their T in samples.
    Returns None when no sample of the gate has a full 4,096-sample history.
    """
    r = np.asarray(samples, dtype=complex)
    t = np.asarray(times, dtype=float)
    prod = np.zeros(r.size, dtype=complex)
    prod[AC_LAG:] = r[AC_LAG:] * np.conj(r[:-AC_LAG])
    cum_prod = np.concatenate([[0], np.cumsum(prod)])
    cum_pow = np.concatenate([[0], np.cumsum(np.abs(r) ** 2)])
    n = np.arange(AC_SPAN, r.size)
    p = cum_prod[n + 1] - cum_prod[n + 1 - AC_LAG]
    energy = 0.5 * (cum_pow[n + 1] - cum_pow[n + 1 - (AC_SPAN + 1)])
    candidate = t[n] - AC_SPAN - predicted
    gate = np.abs(candidate) <= cfg.window
    if not np.any(gate):
        return None
    idx = np.flatnonzero(gate)
    mag2 = np.abs(p[idx]) ** 2
    best = idx[int(np.argmax(mag2))]
    return dict(
        p=p[best],
        energy=energy[best],
        offset=float(np.floor(candidate[best])),
        crossed=bool(energy[best] > 0 and np.abs(p[best]) ** 2 >= cfg.ac_threshold * energy[best] ** 2),
        metric=float(np.abs(p[best]) ** 2 / max(energy[best] ** 2, 1e-30)),
        cfo=float(np.angle(p[best]) / (2 * np.pi * AC_LAG)),
    )


def cir_tests(cir, backoff, cfg):
    """Peak in the lag window, neighbours, peak-over-mean test."""
    power = np.abs(np.asarray(cir, dtype=complex)[:LAGS]) ** 2
    n = np.arange(LAGS)
    lag = wrap_lag(n - backoff)
    inside = np.flatnonzero(np.abs(lag) <= cfg.window)
    peak_bin = int(inside[np.argmax(power[inside])])
    p0 = power[peak_bin]
    below = power[(peak_bin - 1) % LAGS]
    above = power[(peak_bin + 1) % LAGS]
    outside = power.sum() - p0 - below - above
    mean = outside / (LAGS - 3)
    return dict(
        peak_bin=peak_bin,
        peak_lag=int(wrap_lag(peak_bin - backoff)),
        peak=p0,
        below=below,
        above=above,
        ratio=float(p0 / mean) if mean > 0 else np.inf,
        passed=bool(p0 > 0 and p0 >= cfg.peak_threshold * mean),
    )


def attempt(samples, times, predicted, cir, backoff, cfg):
    """Detection tests of one attempt; the timing and offset come from the reference model."""
    ac = autocorrelation(samples, times, predicted, cfg)
    ct = cir_tests(cir, backoff, cfg)
    agree = ac is not None and (ac["offset"] - PLATEAU_LEN - cfg.agree_tol
                                <= ct["peak_lag"] <= ac["offset"] + cfg.agree_tol)
    crossed = ac is not None and ac["crossed"]
    return dict(
        ok=bool(crossed and agree and ct["passed"]),
        crossed=crossed,
        agree=bool(agree),
        peak_passed=ct["passed"],
        cfo=ac["cfo"] if ac else 0.0,
        metric=ac["metric"] if ac else 0.0,
        offset=ac["offset"] if ac else None,
        peak_lag=ct["peak_lag"],
        peak_ratio=ct["ratio"],
    )
