import numpy as np

T_ONE = 1 << 16
TAU_SHIFT = 40  # tau = (T - start) / 2^40, in units of 2^24 samples
DOPPLER_LSB = 2.0 ** -64  # cycles per sample
DELAY_LSB = 2.0 ** -40  # samples
MIN_LEAD = 65536  # samples


def signed64(value):
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >> 63 else value


class Segment:
    def __init__(self, start, doppler, delay, arm_t=None, switch=False):
        self.start = start
        self.switch = switch
        self.doppler = [signed64(c) for c in doppler]
        self.delay = [signed64(c) for c in delay]
        self.arm_t = arm_t

    def _poly(self, coef, t):
        tau = (np.asarray(t, dtype=float) - self.start) / 2.0 ** TAU_SHIFT
        return coef[0] + tau * (coef[1] + tau * (coef[2] + tau * coef[3]))

    def fcw(self, t):
        """Doppler in cycles per sample at time-base value t (T units)."""
        return self._poly([float(c) for c in self.doppler], t) * DOPPLER_LSB

    def delay_samples(self, t):
        return self._poly([float(c) for c in self.delay], t) * DELAY_LSB


class Ephemeris:
    """Time-started segments in arming order; each becomes active on the first T >= its start."""

    def __init__(self, segments=()):
        self.segments = []
        self.rejected = []
        for seg in segments:
            self.arm(seg)

    def arm(self, seg):
        if seg.arm_t is not None and seg.start - seg.arm_t < MIN_LEAD * T_ONE:
            self.rejected.append(seg)
            return
        self.segments.append(seg)

    def _select(self, t):
        t = np.asarray(t, dtype=float)
        index = np.full(t.shape, -1)
        for n, seg in enumerate(self.segments):
            index = np.where(t >= seg.start, n, index)
        return index

    def _eval(self, t, method, idle):
        t = np.asarray(t, dtype=float)
        out = np.full(t.shape, idle)
        index = self._select(t)
        for n, seg in enumerate(self.segments):
            sel = index == n
            if np.any(sel):
                out[sel] = getattr(seg, method)(t[sel])
        return out

    # no Doppler and no usable delay before the first segment
    def fcw(self, t):
        return self._eval(t, "fcw", 0.0)

    def delay(self, t):
        return self._eval(t, "delay_samples", np.nan)


def read_eph(path):
    """Lines 'arm_cycle start c0 c1 c2 c3 d0 d1 d2 d3', with 'sw' added for a switch-carried segment."""
    eph = Ephemeris()
    with open(path) as f:
        for line in f:
            fields = line.split()
            switch = len(fields) == 11 and fields[10] == "sw"
            if len(fields) != 10 and not switch:
                continue
            v = [int(x) for x in fields[:10]]
            eph.segments.append(Segment(v[1], v[2:6], v[6:10], arm_t=v[0] * T_ONE, switch=switch))
    return eph
