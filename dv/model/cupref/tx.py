import numpy as np

from . import waveform as wf


def symbol_samples(grid):
    """4,608 TX samples of one symbol from its values on the active indices."""
    spectrum = np.zeros(wf.FFT_N, dtype=complex)
    spectrum[wf.ACTIVE_BIN] = grid
    body = np.fft.ifft(spectrum) * wf.FFT_N
    return np.concatenate([body[-wf.CP_LEN:], body]) * wf.TX_SCALE


class Frame:
    """Bits, data symbols and the active-index grid of one frame."""

    def __init__(self, modulation, root, rng):
        self.modulation = modulation
        self.root = root
        q = wf.BITS_PER_BIN[modulation]
        self.grid = np.zeros((wf.SYMS_PER_FRAME, wf.ACTIVE_BINS), dtype=complex)
        self.bits = np.zeros((wf.DATA_SYMS, wf.DATA_SETS[3].size, 8), dtype=np.uint8)
        self.data = np.zeros((wf.DATA_SYMS, wf.DATA_SETS[3].size), dtype=complex)
        self.grid[0] = wf.preamble_grid(root)
        for s in range(1, wf.SYMS_PER_FRAME):
            bins = wf.data_bins(s)
            bits = rng.integers(0, 2, size=(bins.size, q), dtype=np.uint8)
            d = wf.modulate(bits, modulation)
            self.bits[s - 1, : bins.size, :q] = bits
            self.data[s - 1, : bins.size] = d
            self.grid[s, bins] = d
            p = wf.pilots(s)
            self.grid[s, p] = wf.PILOT_VALUE[p]

    def samples(self):
        return np.concatenate([symbol_samples(g) for g in self.grid])


def decoy_grid(rng, gain_db):
    """Preamble-like symbol: random QPSK on every even active subcarrier, so 2,048-periodic, no ZC."""
    x = np.zeros(wf.ACTIVE_BINS, dtype=complex)
    qpsk = (1 - 2 * rng.integers(0, 2, wf.PREAMBLE_A.size)) + 1j * (1 - 2 * rng.integers(0, 2, wf.PREAMBLE_A.size))
    x[wf.PREAMBLE_A] = qpsk * 10.0 ** (gain_db / 20.0)
    return x


def per_frame(values, frames):
    """Expand a list given per frame; the last entry repeats."""
    values = list(values)
    return [values[min(f, len(values) - 1)] for f in range(frames)]


def transmit(frames, mods, roots, seed):
    rng = np.random.default_rng(seed)
    mods = per_frame(mods, frames)
    roots = per_frame(roots, frames)
    return [Frame(mods[f], roots[f], rng) for f in range(frames)]
