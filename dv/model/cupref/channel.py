import numpy as np

from . import waveform as wf


def fractional_delay(samples, delay):
    """Delay by a real number of samples through the DFT of a zero-padded record."""
    n = 1 << int(np.ceil(np.log2(samples.size + 2 * abs(int(delay)) + 4096)))
    freq = np.fft.fftfreq(n)
    padded = np.zeros(n, dtype=complex)
    padded[: samples.size] = samples
    return np.fft.ifft(np.fft.fft(padded) * np.exp(-2j * np.pi * freq * delay))


def awgn_channel(tx, delay=0.0, cfo=0.0, phase=0.0, snr_db=None, taps=((0.0, 1.0),), seed=0,
                 length=None):
    """RX record starting at the TX epoch: multipath (delay, gain), CFO in cycles per sample, AWGN.

    snr_db is the signal-to-noise ratio on the active subcarriers.
    """
    if length is None:
        length = tx.size + int(np.ceil(delay)) + 600
    out = np.zeros(length, dtype=complex)
    for tap_delay, gain in taps:
        out += gain * fractional_delay(tx, delay + tap_delay)[:length]
    out *= np.exp(2j * np.pi * (cfo * np.arange(length) + phase))
    if snr_db is not None:
        rng = np.random.default_rng(seed)
        signal = np.mean(np.abs(tx) ** 2) * sum(abs(g) ** 2 for _, g in taps)
        in_band = signal / 10.0 ** (snr_db / 10.0)
        sigma2 = in_band * wf.FFT_N / wf.ACTIVE_BINS
        out += np.sqrt(sigma2 / 2) * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return out
