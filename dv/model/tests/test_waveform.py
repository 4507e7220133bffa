import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import llr, tx  # noqa: E402
from cupref import waveform as wf  # noqa: E402


class Prbs(unittest.TestCase):
    def test_recursion(self):
        w = wf.prbs(5000)
        self.assertTrue(np.all(w[:11] == 1))
        for n in range(11, 5000):
            self.assertEqual(w[n], w[n - 9] ^ w[n - 11])

    def test_maximal_length(self):
        w = wf.prbs(3 * 2047)
        self.assertTrue(np.array_equal(w[:2047], w[2047:4094]))
        for period in range(1, 2047):
            if 2047 % period == 0:
                self.assertFalse(np.array_equal(w[:2047], w[period:period + 2047]))
        self.assertEqual(int(np.sum(w[:2047])), 1024)

    def test_pilot_values(self):
        self.assertTrue(np.all(np.abs(wf.PILOT_VALUE) == 4.0 / 3.0))
        self.assertEqual(wf.PILOT_VALUE[0], -4.0 / 3.0)
        self.assertEqual(wf.PILOT_VALUE[11], 4.0 / 3.0)


class Preamble(unittest.TestCase):
    def test_zadoff_chu(self):
        for root in (1, 25, 800, 1600):
            z = np.exp(-1j * np.pi * root * np.arange(1601) * np.arange(1, 1602) / 1601)
            self.assertTrue(np.allclose(np.abs(np.fft.fft(z)), np.sqrt(1601)))
            corr = np.fft.ifft(np.abs(np.fft.fft(z)) ** 2)
            self.assertLess(np.max(np.abs(corr[1:])), 1e-6)
            self.assertTrue(np.allclose(wf.zadoff_chu(root), z[:1600]))

    def test_halves_and_power(self):
        x = tx.symbol_samples(wf.preamble_grid(7))
        body = x[wf.CP_LEN:]
        self.assertTrue(np.allclose(body[:2048], body[2048:]))
        self.assertTrue(np.allclose(x[:wf.CP_LEN], body[-wf.CP_LEN:]))
        self.assertAlmostEqual(np.sum(np.abs(wf.preamble_grid(7)) ** 2), 3200.0)
        self.assertTrue(np.all(wf.PREAMBLE_K % 2 == 0))
        self.assertEqual(wf.PREAMBLE_K.size, 1600)


class Grid(unittest.TestCase):
    def test_bins(self):
        self.assertEqual(wf.ACTIVE_K.size, 3200)
        self.assertTrue(np.array_equal(wf.active_of_k(wf.ACTIVE_K), np.arange(3200)))
        self.assertEqual(int(np.sum(wf.active_of_bin(np.arange(4096)) >= 0)), 3200)
        self.assertEqual(int(wf.active_of_bin(0)), -1)
        self.assertEqual(int(wf.active_of_bin(4096 - 1600)), 0)
        self.assertEqual(int(wf.active_of_bin(1600)), 3199)

    def test_pilot_sets(self):
        self.assertEqual([p.size for p in wf.PILOT_SETS], [267, 267, 267, 266])
        self.assertEqual([d.size for d in wf.DATA_SETS], [2933, 2933, 2933, 2934])
        comb = np.sort(np.concatenate(wf.PILOT_SETS))
        self.assertTrue(np.array_equal(comb, wf.COMB_A))
        self.assertEqual([wf.pilot_phase(s) for s in (1, 2, 3, 4, 5, 127)], [0, 1, 2, 3, 0, 2])

    def test_timing(self):
        f, s, i = wf.frame_symbol_sample(np.array([0, 4607, 4608, 589823, 589824 + 9300]))
        self.assertEqual(list(f), [0, 0, 0, 0, 1])
        self.assertEqual(list(s), [0, 0, 1, 127, 2])
        self.assertEqual(list(i), [0, 4607, 0, 4607, 84])


class Constellations(unittest.TestCase):
    def test_power_and_gray(self):
        for modulation in wf.MODULATIONS:
            points, bits = wf.constellation(modulation)
            self.assertAlmostEqual(float(np.mean(np.abs(points) ** 2)), 1.0)
            self.assertEqual(len(set(np.round(points, 9))), points.size)
            step = np.min(np.abs(points[:, None] - points[None, :]) + 10 * np.eye(points.size))
            for n in range(points.size):
                near = np.abs(points - points[n]) < step * 1.01
                near[n] = False
                self.assertTrue(np.all(np.sum(bits[near] != bits[n], axis=1) == 1))

    def test_axis_bits(self):
        points, bits = wf.constellation("256qam")
        bits = bits.astype(int)
        self.assertTrue(np.all(np.sign(points.real) == 1 - 2 * bits[:, 0]))
        self.assertTrue(np.all(np.sign(points.imag) == 1 - 2 * bits[:, 1]))
        self.assertAlmostEqual(points[0], (5 + 5j) / np.sqrt(170))
        self.assertAlmostEqual(wf.modulate([1, 0, 1, 1], "16qam"), (-3 + 3j) / np.sqrt(10))


class Llr(unittest.TestCase):
    def test_sign(self):
        for modulation in wf.MODULATIONS:
            points, bits = wf.constellation(modulation)
            values = llr.maxlog(points, np.ones(points.size), np.ones(points.size), modulation)
            self.assertTrue(np.all((values > 0) == (bits == 0)))

    def test_quantize(self):
        raw = np.array([0.49, 0.5, -0.5, -1.5, 2.5, 40.0, -40.0, -31.6])
        self.assertEqual(list(llr.quantize(raw, 64)), [0, 1, -1, -2, 3, 31, -31, -31])
        self.assertEqual(list(llr.quantize(np.array([1.0, 3.0]), 32)), [1, 2])


if __name__ == "__main__":
    unittest.main()
