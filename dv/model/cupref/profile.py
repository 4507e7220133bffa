import numpy as np

from . import waveform as wf

POINTS = 2048
COMB_STEP = 3
M_MAX = 533
M = np.arange(-M_MAX, M_MAX + 1)
TAPER = np.cos(np.pi * M / 1068.0) ** 2
PERIOD = wf.FFT_N / COMB_STEP  # unambiguous delay span, 1,365.33 samples
PATH_TAPS = 4  # taps after the earliest kept tap searched for the path tap
CENTROID_TAPS = 4  # taps each side of the path tap in the centroid
FRAC_BITS = 16

# Profile groups by symbol
EARLY_SYMBOLS = range(4, 65, 4)
LATE_SYMBOLS = range(68, 125, 4)
LINE_SPAN = 16  # updates between the groups' mean positions needed for the line

# Spans in thirds of a sample, so their edges compare exactly
SPAN_LOW3 = -8 * 3
SPAN_HIGH3 = 520 * 3
WINDOW_HIGH3 = 512 * 3
FLOOR_LOW3 = 528 * 3
FLOOR_HIGH3 = wf.FFT_N - 16 * 3

TAPS = np.arange(POINTS)
THIRDS = np.where(TAPS < POINTS // 2, 2 * TAPS, 2 * (TAPS - POINTS))  # 3 * d(l)
UNWRAPPED3 = 2 * TAPS  # 3 * d(l) on the period that starts at tap 0
SPAN = (THIRDS >= SPAN_LOW3) & (THIRDS <= SPAN_HIGH3)
FLOOR = (UNWRAPPED3 >= FLOOR_LOW3) & (UNWRAPPED3 <= FLOOR_HIGH3)


# PROFILE OF ONE SYMBOL
def _comb_values(h):
    """Estimates on k = 3m, m = -533..533, from a mapping, a natural-order spectrum or a comb array."""
    k = COMB_STEP * M
    if isinstance(h, np.ndarray) and h.shape == (wf.FFT_N,):
        values = h[np.mod(k, wf.FFT_N)].astype(complex)
    elif isinstance(h, np.ndarray) and h.shape == (M.size,):
        values = h.astype(complex)
    else:
        values = np.array([h[int(kk)] if kk != 0 else 0.0 for kk in k], dtype=complex)
    values[M_MAX] = 0.0
    return values


def entries(h, backoff):
    """The 1,067 entries for m = -533..533 with the DC entry filled from k = -3 and 3.

    The neighbours carry the backoff's ramp in opposite directions. Turning
    each back by theta3 and averaging leaves a DC entry without the ramp,
    which is what the ramp gives at k = 0.
    """
    values = _comb_values(h)
    theta3 = 2 * np.pi * COMB_STEP * backoff / wf.FFT_N
    values[M_MAX] = (values[M_MAX - 1] * np.exp(-1j * theta3) + values[M_MAX + 1] * np.exp(1j * theta3)) / 2
    return values


def powers(values):
    """p(l), l = 0..2047, of the tapered entries through the 2,048-point inverse transform."""
    grid = np.zeros(POINTS, dtype=complex)
    grid[np.mod(M, POINTS)] = TAPER * np.asarray(values, dtype=complex)
    return np.abs(np.fft.ifft(grid) * POINTS) ** 2


def tap_delay(l):
    """d(l) in samples after the window start."""
    l = np.asarray(l)
    return np.where(l < POINTS // 2, 2.0 * l / 3.0, 2.0 * (l - POINTS) / 3.0)


def weight(p):
    """w_j, the profile's power over the search span."""
    return float(np.sum(np.asarray(p, dtype=float)[SPAN]))


# FRAME EVALUATION
def evaluate(accumulated, threshold_code):
    """First path d_g, last kept tap, kept power and flags of a group's powers A_g(l).

    Delays are in samples after the window start. earliest_tap and path_tap
    are tap indices l, and None when no tap is kept.
    """
    a = np.asarray(accumulated, dtype=float)
    threshold = (int(threshold_code) & 0xFFFF) / 65536.0
    floor = float(np.mean(a[FLOOR]))
    peak = float(np.max(a[SPAN]))
    result = dict(found=False, outside=False, first_path=0.0, last_tap=0.0, kept_power=0.0, floor=floor,
                  earliest_tap=None, path_tap=None, peak=peak)
    if peak <= floor:
        return result

    kept = SPAN & (a - floor > threshold * (peak - floor))
    kept_taps = np.flatnonzero(kept)
    order = kept_taps[np.argsort(THIRDS[kept_taps], kind="stable")]
    earliest = int(order[0])
    latest = int(order[-1])

    # path tap, earliest on a tie
    near = np.mod(earliest + np.arange(PATH_TAPS + 1), POINTS)
    path = int(near[np.argmax(a[near])])

    # centroid over the unwrapped neighbourhood
    offsets = np.arange(-CENTROID_TAPS, CENTROID_TAPS + 1)
    around = np.mod(path + offsets, POINTS)
    q = np.maximum(a[around] - floor, 0.0)
    delays = THIRDS[path] / 3.0 + 2.0 * offsets / 3.0
    first_path = float(np.sum(delays * q) / np.sum(q))

    outside = bool(np.any((THIRDS[kept_taps] < 0) | (THIRDS[kept_taps] > WINDOW_HIGH3)))
    result.update(found=True, outside=outside, first_path=first_path, last_tap=float(THIRDS[latest] / 3.0),
                  kept_power=float(np.sum(a[kept_taps] - floor)), earliest_tap=earliest, path_tap=path,
                  kept=int(kept_taps.size))
    return result


# FRAME ARRIVAL
def group_of(symbol):
    """0 for a symbol of the early group, 1 for the late group, None for a symbol without a profile."""
    if symbol in EARLY_SYMBOLS:
        return 0
    if symbol in LATE_SYMBOLS:
        return 1
    return None


def terms(delay_s, delay_0, rate_s, updates_s):
    """Loop terms (u_j, n_j, c_j) of a profile, in samples and updates.

    delay_s and delay_0 are the timing loop's delay at the first sample of
    the symbol and of the frame, rate_s its rate state then (samples per
    update) and updates_s the updates applied in between.
    """
    u = delay_s - delay_0
    return u, float(updates_s), u - rate_s * updates_s


def correction(delay_s, delay_0, rate_s, updates_s):
    """c_j = (D(s) - D(0)) - r(s) * n(s), in samples."""
    return terms(delay_s, delay_0, rate_s, updates_s)[2]


def frame_offset(first_path, backoff, weights, corrections):
    """d_g - B + sum w_j * c_j / W_g, the rate-state offset of one group."""
    w = np.asarray(weights, dtype=float)
    c = np.asarray(corrections, dtype=float)
    total = float(np.sum(w))
    mean = float(np.sum(w * c) / total) if total > 0 else 0.0
    return first_path - backoff + mean


class Group:
    """Summed powers A_g(l) and per-profile loop terms of one group of a frame."""

    def __init__(self):
        self.powers = np.zeros(POINTS)
        self.weights = []
        self.u = []
        self.n = []
        self.c = []

    @property
    def count(self):
        return len(self.weights)

    def add(self, p, u, n, c):
        """Accumulates profile powers p(l) with the terms of terms()."""
        p = np.asarray(p, dtype=float)
        self.powers = self.powers + p
        self.weights.append(weight(p))
        self.u.append(float(u))
        self.n.append(float(n))
        self.c.append(float(c))

    def means(self):
        """(W_g, sum w*u / W_g, sum w*n / W_g, sum w*c / W_g); zero means when W_g is zero."""
        w = np.asarray(self.weights, dtype=float)
        total = float(np.sum(w))
        if total <= 0:
            return total, 0.0, 0.0, 0.0
        return (total, float(np.sum(w * self.u) / total), float(np.sum(w * self.n) / total),
                float(np.sum(w * self.c) / total))


def frame_result(early, late, backoff, threshold_code):
    """Profile result of a frame from its early and late Group.

    Keys of the result:
      found, outside, count   a group found, a kept tap outside the window,
                              profiles in both groups
      first_path              o, the first path relative to the window start
                              at the frame's first sample (samples)
      mean_path               d_m, the found groups' first paths weighted by W_g
      offset                  o - B, added to the commit time
      last_tap, kept_power    later last kept tap and summed kept power of
                              the found groups
      line                    True when o comes from the line through both
                              groups, False for the rate-state fallback
      groups                  the evaluate() result of each group with its
                              W, y and m (y and m only for a found group)
    Delays that need a found group are 0.0 when neither is found.
    """
    groups = []
    for group in (early, late):
        total, u, n, c = group.means()
        result = evaluate(group.powers, threshold_code) if group.count else dict(found=False, outside=False)
        result.update(count=group.count, weight=total)
        if result["found"]:
            result.update(y=result["first_path"] + u, m=n, rate_offset=result["first_path"] + c)
        groups.append(result)
    found = [g for g in groups if g["found"]]
    out = dict(found=bool(found), outside=any(g["outside"] for g in groups), count=early.count + late.count,
               backoff=backoff, first_path=0.0, mean_path=0.0, offset=0.0, last_tap=0.0, kept_power=0.0,
               line=False, groups=groups)
    if not found:
        return out

    first, second = groups
    if first["found"] and second["found"] and second["m"] - first["m"] >= LINE_SPAN:
        o = first["y"] - (second["y"] - first["y"]) * first["m"] / (second["m"] - first["m"])
        out["line"] = True
    else:
        o = found[0]["rate_offset"]
    total = sum(g["weight"] for g in found)
    mean_path = sum(g["weight"] * g["first_path"] for g in found) / total if total > 0 else found[0]["first_path"]
    out.update(first_path=o, mean_path=mean_path, offset=o - backoff,
               last_tap=max(g["last_tap"] for g in found), kept_power=sum(g["kept_power"] for g in found))
    return out


def to_q16(value):
    """Signed Q16.16 code, rounded to nearest."""
    return int(np.floor(value * (1 << FRAC_BITS) + 0.5))


# NOISELESS TRUTH
def channel_spectrum(taps, backoff):
    """Channel response on k = 3m as the estimator sees it, the paths B samples into the window."""
    k = COMB_STEP * M
    h = np.zeros(M.size, dtype=complex)
    for delay, gain in taps:
        h += gain * np.exp(-2j * np.pi * k * (delay + backoff) / wf.FFT_N)
    return h


def truth_profile(taps, backoff):
    return powers(entries(channel_spectrum(taps, backoff), backoff))


def truth_first_path(taps, backoff, threshold_code):
    """First path of the noiseless tapered profile, in samples relative to the TX grid.

    taps holds (delay, complex gain) pairs with delays relative to the TX
    grid. The result is the profile's first path less B, so a single path
    returns about its own delay. It is None when the profile keeps no tap.
    """
    result = evaluate(truth_profile(taps, backoff), threshold_code)
    if not result["found"]:
        return None
    return result["first_path"] - backoff
