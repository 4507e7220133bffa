import numpy as np

from . import frontend, llr, wiener
from . import waveform as wf


class SymbolResult:
    pass


class Receiver:
    """Per-symbol algorithm of the specification, from the FFT output onwards."""

    def __init__(self, wiener_sets=None):
        self.wiener_sets = wiener.default_sets() if wiener_sets is None else wiener_sets
        self.comb = None

    def invalidate(self):
        self.comb = None

    def preamble(self, y, root, backoff):
        x0 = wf.preamble_grid(root)
        hp = y * np.conj(x0) / 2.0
        self.preamble_timing = preamble_timing(hp, backoff)
        theta = 2 * np.pi * backoff / wf.FFT_N
        down, up = np.exp(-1j * theta), np.exp(1j * theta)
        comb = np.empty(wf.COMB_ENTRIES, dtype=complex)
        for c, a in enumerate(wf.COMB_A):
            k = wf.ACTIVE_K[a]
            if k % 2 == 0:
                comb[c] = hp[a]
            elif k == -1:
                comb[c] = hp[a - 1] * down
            else:
                comb[c] = (hp[a - 1] * down + hp[a + 1] * up) / 2.0
        self.comb = comb

    def symbol(self, spectrum, frame, symbol, cfg):
        """spectrum: FFT of the window in natural bin order. Returns a SymbolResult or None."""
        y = spectrum[wf.ACTIVE_BIN]
        if symbol == 0:
            self.preamble(y, cfg["zc_root"], cfg["backoff"])
            return None
        if self.comb is None:
            return None

        p = wf.pilots(symbol)
        xp = wf.PILOT_VALUE[p]
        cp = self.comb[p // 3]
        yp = y[p]

        # CPE, noise, pilot power
        r = np.sum(yp * np.conj(xp * cp))
        phi = np.angle(r)
        nvar = np.sum(np.abs(yp - xp * cp * np.exp(1j * phi)) ** 2) / (2 * p.size)
        ppow = np.sum(np.abs(yp) ** 2) / (p.size * 16.0 / 9.0)

        # LS and comb update
        ls = yp / xp * np.exp(-1j * phi)
        self.comb[p // 3] = ls

        # timing discriminator
        left = p[:-1][(p[1:] - p[:-1] == 12) & ((p[:-1] < 1600) == (p[1:] < 1600))]
        s = np.sum(ls[np.searchsorted(p, left + 12)] * np.conj(ls[np.searchsorted(p, left)]))
        tau = -np.angle(s) * wf.FFT_N / (2 * np.pi * 12)

        # frequency interpolation
        taps, first = self.wiener_sets[cfg["wiener_set"]]
        h = wiener.interpolate(self.comb, taps, first)
        g = h * np.exp(1j * phi)

        # MMSE and LLRs on the data bins
        d = wf.data_bins(symbol)
        gd = g[d]
        power = np.abs(gd) ** 2
        res = SymbolResult()
        res.frame, res.symbol = frame, symbol
        res.modulation = cfg["modulation"]
        res.bins = wf.ACTIVE_BIN[d]
        res.active = d
        res.y = y[d]
        res.g = gd
        res.x = np.conj(gd) * y[d] / (power + nvar)
        res.x_u = np.conj(gd) * y[d] / power
        res.nvar, res.ppow, res.phi = nvar, ppow, phi
        res.h = h
        res.tau = tau
        res.disc = tau - cfg["backoff"]
        res.llr = llr.maxlog(res.x_u, power, np.full(power.shape, nvar), cfg["modulation"])
        res.codes = llr.quantize(res.llr, cfg["llr_scale"])
        return res


def preamble_timing(hp, backoff):
    """Centroid delay less B from the slope of the preamble estimate over even bins two apart."""
    k = wf.ACTIVE_K[wf.PREAMBLE_A]
    step = (np.diff(k) == 2)
    s = np.sum(hp[wf.PREAMBLE_A[1:]][step] * np.conj(hp[wf.PREAMBLE_A[:-1]][step]))
    return float(-np.angle(s) * wf.FFT_N / (2 * np.pi * 2)) - backoff


def fft_window(samples):
    return np.fft.fft(samples)


_DEFAULT_SETS = {}


def default_receiver():
    if not _DEFAULT_SETS:
        _DEFAULT_SETS.update(wiener.default_sets())
    return Receiver(_DEFAULT_SETS)


def receive(slots, t0, tx_epoch, fcw_fn, delay_fn, frame_cfgs, receiver=None,
            extra_delay=None, first_frame=0, last_symbol=wf.SYMS_PER_FRAME - 1,
            interpolator="ideal"):
    """Reference receiver over a record of RX slots.

    slots: complex samples, one per slot; slot c at time t0 + c (samples), or
    at t0[c] when t0 is an array (a steered time base).
    fcw_fn, delay_fn: functions of time in samples (cycles per sample, samples).
    frame_cfgs: one dict per TX frame. Returns the SymbolResults in order.
    """
    if receiver is None:
        receiver = default_receiver()
    index = np.arange(slots.size, dtype=float)
    times = t0 + index if np.ndim(t0) == 0 else np.asarray(t0, dtype=float)
    t0 = times[0]
    derotated = frontend.derotate(slots, fcw_fn(times))
    mapping = frontend.Mapping(tx_epoch, delay_fn, times[::64])
    results = []
    started = False
    for f in range(first_frame, len(frame_cfgs)):
        cfg = frame_cfgs[f]
        for s in range(last_symbol + 1):
            m = frontend.window_indices(f, s, cfg["backoff"])
            pos = np.interp(mapping(m, extra_delay), times, index, left=np.nan, right=np.nan)
            window = frontend.interpolate(derotated, pos, interpolator)
            if np.any(np.isnan(window)):
                if started:
                    return results
                continue
            if s == 0:
                started = True
            if not started:
                continue
            res = receiver.symbol(fft_window(window), f, s, cfg)
            if res is not None:
                res.window_start = float(np.interp(pos[0], index, times))
                results.append(res)
    return results
