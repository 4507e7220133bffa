import numpy as np

from . import waveform as wf


def maxlog(x_u, gain, nvar, modulation):
    """Max-log LLRs (bins, q) by search over every constellation point. Positive favours 0."""
    points, bits = wf.constellation(modulation)
    dist = np.abs(x_u[:, None] - points[None, :]) ** 2
    q = bits.shape[1]
    llr = np.empty((x_u.size, q))
    for i in range(q):
        d1 = dist[:, bits[:, i] == 1].min(axis=1)
        d0 = dist[:, bits[:, i] == 0].min(axis=1)
        llr[:, i] = d1 - d0
    return llr * (gain / nvar)[:, None]


def round_half_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


def quantize(llr, llr_scale):
    """6-bit output code, llr_scale being the raw unsigned Q6.6 field."""
    return np.clip(round_half_away(llr * llr_scale / 64.0), -31, 31).astype(np.int64)
