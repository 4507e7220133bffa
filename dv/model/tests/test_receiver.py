import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import channel, frontend, rx, tx, wiener  # noqa: E402
from cupref import waveform as wf  # noqa: E402

SYMBOLS = 40


def run(modulations, snr_db, delay=10.3, rx_delay=None, taps=((0.0, 1.0),), cfo=0.0, seed=1,
        backoff=32):
    frames = tx.transmit(len(modulations), modulations, [25, 1201], seed)
    sent = np.concatenate([f.samples() for f in frames])
    record = channel.awgn_channel(sent, delay=delay, cfo=cfo, phase=0.7, snr_db=snr_db, taps=taps,
                                  seed=seed)
    cfgs = [dict(modulation=f.modulation, zc_root=f.root, backoff=backoff, llr_scale=64, wiener_set=0)
            for f in frames]
    rx_delay = delay if rx_delay is None else rx_delay
    results = rx.receive(record, 0.0, 0.0, lambda t: np.full_like(t, cfo),
                         lambda t: np.full_like(t, rx_delay), cfgs, last_symbol=SYMBOLS)
    return frames, results


def data_snr_db(snr_db):
    """The SNR counts the boosted pilots in the signal power."""
    mean_power = (2933 + 267 * 16.0 / 9.0) / 3200
    return snr_db - 10 * np.log10(mean_power)


class IdealChannel(unittest.TestCase):
    def test_no_bit_errors(self):
        # paths at B - 8 and B + 16, inside the profile of Wiener set 0
        frames, results = run(list(wf.MODULATIONS), None, taps=((0.0, 1.0), (24.0, 0.5j)),
                              rx_delay=18.3, cfo=2e-6)
        self.assertEqual(len(results), 4 * SYMBOLS)
        for r in results:
            q = wf.BITS_PER_BIN[r.modulation]
            sent = frames[r.frame].bits[r.symbol - 1, : r.bins.size, :q]
            wrong = np.any((r.llr < 0) != (sent == 1), axis=1)
            self.assertEqual(int(np.sum(wrong)), 0, f"frame {r.frame} symbol {r.symbol}")
            self.assertTrue(np.all(np.abs(r.codes) <= 31))

    def test_timing_discriminator(self):
        for rx_delay, expected in ((10.3, 0.0), (14.3, -4.0), (2.3, 8.0)):
            _, results = run(["qpsk"], 30, rx_delay=rx_delay)
            disc = np.mean([r.disc for r in results])
            self.assertAlmostEqual(disc, expected, delta=0.05)

    def test_two_paths_centroid(self):
        taps = ((0.0, 1.0), (40.0, 1.0))
        _, results = run(["qpsk"], 30, taps=taps)
        self.assertAlmostEqual(np.mean([r.disc for r in results]), 20.0, delta=0.5)


    def test_preamble_timing(self):
        # the 2-bin slope reads angle(sum |g|^2 exp(-j 2 pi 2 d / 4096)), 8.15 samples for this echo
        # against a centroid of 8.21, where the 12-bin slope of the data symbols reads about 7.15
        echo = 10.0 ** (-8.0 / 20.0) * np.exp(1j * np.deg2rad(150.0))
        slope = -np.angle(1.0 + abs(echo) ** 2 * np.exp(-2j * np.pi * 2 * 60.0 / wf.FFT_N)) * wf.FFT_N / (4 * np.pi)
        for taps, expected in ((((0.0, 1.0),), -4.0), (((0.0, 1.0), (60.0, echo)), slope - 4.0)):
            frames = tx.transmit(1, ["qpsk"], [25], 1)
            record = channel.awgn_channel(frames[0].samples(), delay=10.3, taps=taps)
            cfgs = [dict(modulation="qpsk", zc_root=25, backoff=32, llr_scale=64, wiener_set=0)]
            receiver = rx.default_receiver()
            results = rx.receive(record, 0.0, 0.0, np.zeros_like, lambda t: np.full_like(t, 14.3), cfgs,
                                 receiver=receiver, last_symbol=8)
            self.assertAlmostEqual(receiver.preamble_timing, expected, delta=0.02)
        self.assertLess(np.mean([r.disc for r in results]) - expected, -0.8)


class PreambleComb(unittest.TestCase):
    def comb_ratio(self, backoff):
        gain = 0.8 * np.exp(2j * np.pi * 0.7)
        frames = tx.transmit(1, ["qpsk"], [25], 1)
        record = channel.awgn_channel(frames[0].samples(), phase=0.7, taps=((0.0, 0.8),))
        cfgs = [dict(modulation="qpsk", zc_root=25, backoff=backoff, llr_scale=64, wiener_set=0)]
        receiver = rx.default_receiver()
        rx.receive(record, 0.0, 0.0, np.zeros_like, np.zeros_like, cfgs, receiver=receiver,
                   last_symbol=0)

        # channel with the window's ramp, in receiver units
        k = wf.ACTIVE_K[wf.COMB_A]
        ramp = np.exp(-2j * np.pi * k * backoff / wf.FFT_N)
        truth = gain * ramp * wf.FFT_N * wf.TX_SCALE
        return k, receiver.comb / truth

    def test_flat_channel(self):
        for backoff in (128, 0, 300):
            k, ratio = self.comb_ratio(backoff)
            for name, entries in (("even", k % 2 == 0), ("odd", (k % 2 == 1) & (k != -1)),
                                  ("k = -1", k == -1)):
                self.assertTrue(np.any(entries))
                worst = np.max(np.abs(ratio[entries] - 1))
                self.assertLess(worst, 1e-9, f"B = {backoff}, {name} entries")


class Interpolators(unittest.TestCase):
    def test_tones_to_band_edge(self):
        rng = np.random.default_rng(1)
        freq = rng.uniform(-0.39, 0.39, 40)
        phase = rng.uniform(0.0, 1.0, 40)

        def tones(t):
            return np.sum(np.exp(2j * np.pi * (freq[:, None] * t[None, :] + phase[:, None])), axis=0)

        samples = tones(np.arange(4000.0))
        position = np.arange(100, 3900) + rng.uniform(0.0, 1.0, 3800)
        exact = tones(position)
        for method, low, high in (("ideal", -200.0, -90.0), ("farrow", -43.0, -39.0)):
            error = frontend.interpolate(samples, position, method) - exact
            error_db = 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(exact) ** 2))
            self.assertTrue(low < error_db < high, f"{method} {error_db:.1f} dB")


class Awgn(unittest.TestCase):
    def test_evm_against_theory(self):
        taps, _ = wiener.design(*wiener.PROFILES[0])
        estimate_noise = np.mean(np.sum(np.abs(taps) ** 2, axis=1)) * 9.0 / 16.0
        for snr in (0, 10, 20, 25):
            frames, results = run(["16qam"], snr, seed=snr + 3)
            err = err_u = power = 0.0
            for r in results:
                d = frames[0].data[r.symbol - 1, : r.bins.size]
                err += np.sum(np.abs(r.x - d) ** 2)
                err_u += np.sum(np.abs(r.x_u - d) ** 2)
                power += np.sum(np.abs(d) ** 2)
            sigma2 = 10 ** (-data_snr_db(snr) / 10) * (1 + estimate_noise)
            mmse = 10 * np.log10(sigma2 / (1 + sigma2))
            self.assertAlmostEqual(10 * np.log10(err / power), mmse, delta=0.6, msg=f"{snr} dB")
            if snr >= 10:
                self.assertAlmostEqual(10 * np.log10(err_u / power), 10 * np.log10(sigma2),
                                       delta=0.3, msg=f"{snr} dB")


if __name__ == "__main__":
    unittest.main()
