import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import profile  # noqa: E402

BACKOFF = 32
THRESHOLD = 0x1000


class Entries(unittest.TestCase):
    def test_dc_fill_exact_at_backoff(self):
        gain = 0.7 - 0.4j
        values = profile.entries(profile.channel_spectrum([(0.0, gain)], BACKOFF), BACKOFF)
        self.assertAlmostEqual(abs(values[profile.M_MAX] - gain), 0.0, places=12)

    def test_mapping_and_spectrum_agree(self):
        comb = profile.channel_spectrum([(3.25, 1.0), (40.0, 0.5j)], BACKOFF)
        mapping = {int(3 * m): v for m, v in zip(profile.M, comb) if m != 0}
        spectrum = np.zeros(4096, dtype=complex)
        spectrum[np.mod(3 * profile.M, 4096)] = comb
        first = profile.entries(mapping, BACKOFF)
        second = profile.entries(spectrum, BACKOFF)
        self.assertTrue(np.allclose(first, second))
        self.assertEqual(first.size, 1067)

    def test_tap_delay(self):
        self.assertEqual(profile.tap_delay(0), 0.0)
        self.assertAlmostEqual(float(profile.tap_delay(780)), 520.0)
        self.assertAlmostEqual(float(profile.tap_delay(2036)), -8.0)
        self.assertAlmostEqual(float(profile.tap_delay(1023)) - float(profile.tap_delay(1024)), 4096 / 3 - 2 / 3)


class FirstPath(unittest.TestCase):
    def test_fractional_delay_single_path(self):
        for base in (0.0, 7.0, 200.0):
            for step in range(64):
                delay = base + step / 64.0
                found = profile.truth_first_path([(delay, 1.0)], BACKOFF, THRESHOLD)
                self.assertLess(abs(found - delay), 1 / 64.0, msg=f"delay {delay}")

    def test_echo_leaves_first_path(self):
        for late, level in ((40.0, 0.5), (200.0, 0.5), (450.0, 0.5)):
            found = profile.truth_first_path([(0.3, 1.0), (0.3 + late, level)], BACKOFF, THRESHOLD)
            self.assertLess(abs(found - 0.3), 1 / 64.0)

    def test_stronger_late_path(self):
        # the first path is the earliest kept path, not the strongest
        result = profile.evaluate(profile.truth_profile([(2.0, 0.5), (30.0, 1.0)], BACKOFF), THRESHOLD)
        self.assertTrue(result["found"])
        self.assertLess(abs(result["first_path"] - BACKOFF - 2.0), 1 / 64.0)
        self.assertAlmostEqual(result["last_tap"], BACKOFF + 30.0 + 2 / 3, delta=2.0)

    def test_weak_path_below_threshold(self):
        result = profile.evaluate(profile.truth_profile([(0.0, 0.1), (20.0, 1.0)], BACKOFF), THRESHOLD)
        self.assertLess(abs(result["first_path"] - BACKOFF - 20.0), 1 / 64.0)

    def test_scale_free(self):
        taps = [(1.5, 1.0), (60.0, 0.5)]
        one = profile.evaluate(profile.truth_profile(taps, BACKOFF), THRESHOLD)
        many = profile.evaluate(31 * 1e-3 * profile.truth_profile(taps, BACKOFF), THRESHOLD)
        self.assertAlmostEqual(one["first_path"], many["first_path"], places=9)
        self.assertAlmostEqual(one["kept_power"] * 31e-3, many["kept_power"], delta=1e-9 * one["kept_power"])


class Span(unittest.TestCase):
    def test_path_at_span_end(self):
        result = profile.evaluate(profile.truth_profile([(516.0 - BACKOFF, 1.0)], BACKOFF), THRESHOLD)
        self.assertTrue(result["found"])
        self.assertTrue(result["outside"])
        self.assertLess(abs(result["first_path"] - 516.0), 1 / 64.0)

    def test_path_before_window(self):
        result = profile.evaluate(profile.truth_profile([(-4.0 - BACKOFF, 1.0)], BACKOFF), THRESHOLD)
        self.assertTrue(result["found"])
        self.assertTrue(result["outside"])
        self.assertLess(abs(result["first_path"] + 4.0), 1 / 64.0)
        self.assertGreaterEqual(result["earliest_tap"], 2036)

    def test_path_inside_window(self):
        for delay in (3.0, 505.0):
            result = profile.evaluate(profile.truth_profile([(delay - BACKOFF, 1.0)], BACKOFF), THRESHOLD)
            self.assertFalse(result["outside"], msg=f"delay {delay}")

    def test_late_echo_outside(self):
        result = profile.evaluate(profile.truth_profile([(0.0, 1.0), (484.0, 0.7)], BACKOFF), THRESHOLD)
        self.assertTrue(result["outside"])


class NoArrival(unittest.TestCase):
    def test_flat_profile(self):
        self.assertFalse(profile.evaluate(np.ones(2048), THRESHOLD)["found"])

    def test_empty_profile(self):
        self.assertFalse(profile.evaluate(np.zeros(2048), THRESHOLD)["found"])

    def test_power_only_in_floor(self):
        a = np.zeros(2048)
        a[1500] = 100.0
        self.assertFalse(profile.evaluate(a, THRESHOLD)["found"])

    def test_threshold_edge(self):
        # kept means strictly above the fraction of the peak over the floor
        a = np.zeros(2048)
        a[60] = 65536.0
        a[30] = 4096.0
        self.assertEqual(profile.evaluate(a, THRESHOLD)["earliest_tap"], 60)
        a[30] = 4097.0
        self.assertEqual(profile.evaluate(a, THRESHOLD)["earliest_tap"], 30)


class Arrival(unittest.TestCase):
    def test_correction(self):
        self.assertEqual(profile.correction(10.5, 10.0, 0.125, 4), 0.0)
        self.assertAlmostEqual(profile.correction(11.0, 10.0, 0.125, 4), 0.5)

    def test_frame_offset(self):
        offset = profile.frame_offset(33.0, 32, [1.0, 3.0], [0.4, 0.0])
        self.assertAlmostEqual(offset, 1.1)
        self.assertAlmostEqual(profile.frame_offset(33.0, 32, [0.0], [5.0]), 1.0)

    def test_weight_over_span(self):
        p = np.zeros(2048)
        p[[0, 780, 781, 2035, 2036]] = 1.0
        self.assertEqual(profile.weight(p), 3.0)


def path_profile(position, gain=1.0):
    """Noiseless profile of one path at a first path of position samples from the window start."""
    return abs(gain) ** 2 * profile.truth_profile([(position - BACKOFF, 1.0)], BACKOFF)


def group(position, updates, rate=0.0, move=lambda n: 0.0, gain=1.0):
    """Profiles of a path at position in their own mapping, with the loop's delay move(n) after n updates."""
    g = profile.Group()
    for n in updates:
        u, count, c = profile.terms(move(n), 0.0, rate, n)
        g.add(path_profile(position, gain), u, count, c)
    return g


class Groups(unittest.TestCase):
    def test_group_of(self):
        self.assertEqual([profile.group_of(s) for s in (4, 64, 68, 124)], [0, 0, 1, 1])
        self.assertIsNone(profile.group_of(66))
        self.assertIsNone(profile.group_of(128))
        self.assertEqual(len(profile.EARLY_SYMBOLS), 16)
        self.assertEqual(len(profile.LATE_SYMBOLS), 15)

    def test_terms(self):
        u, n, c = profile.terms(11.0, 10.0, 0.125, 4)
        self.assertEqual((u, n), (1.0, 4.0))
        self.assertAlmostEqual(c, 0.5)

    def test_line_removes_loop_moves(self):
        # The path lies on 40 + 0.01 * n in the frame's first mapping, so a
        # profile that sees it at 40.3 was taken after the loop moved the
        # window by 0.01 * n - 0.3. The rate state of 0.05 is wrong on purpose.
        base = profile.evaluate(path_profile(40.3), THRESHOLD)["first_path"]
        early = group(40.3, range(2, 32, 2), rate=0.05, move=lambda n: 0.01 * n - 0.3)
        late = group(40.3, range(34, 64, 2), rate=0.05, move=lambda n: 0.01 * n - 0.3)
        result = profile.frame_result(early, late, BACKOFF, THRESHOLD)
        self.assertTrue(result["found"] and result["line"])
        self.assertAlmostEqual(result["first_path"], base - 0.3, places=9)
        self.assertAlmostEqual(result["offset"], result["first_path"] - BACKOFF, places=12)
        self.assertAlmostEqual(result["mean_path"], base, places=9)
        self.assertEqual(result["count"], 30)

    def test_short_span_falls_back_on_rate(self):
        early = group(50.0, range(0, 10), rate=0.1, move=lambda n: 0.2 * n)
        late = group(50.0, range(10, 20), rate=0.1, move=lambda n: 0.2 * n)
        result = profile.frame_result(early, late, BACKOFF, THRESHOLD)
        d = profile.evaluate(early.powers, THRESHOLD)["first_path"]
        self.assertFalse(result["line"])
        self.assertAlmostEqual(result["first_path"], d + 0.1 * 4.5, places=9)

    def test_late_group_alone(self):
        late = group(60.0, range(40, 60, 2), rate=0.0, move=lambda n: 0.05 * n)
        result = profile.frame_result(profile.Group(), late, BACKOFF, THRESHOLD)
        d = profile.evaluate(late.powers, THRESHOLD)["first_path"]
        self.assertTrue(result["found"])
        self.assertFalse(result["line"])
        self.assertAlmostEqual(result["first_path"], d + 0.05 * 49.0, places=9)
        self.assertAlmostEqual(result["mean_path"], d, places=9)

    def test_mean_path_weights_and_frame_fields(self):
        early = group(30.0, range(0, 16), gain=2.0)
        late = group(33.0, range(30, 45), gain=1.0)
        late.add(profile.truth_profile([(33.0 - BACKOFF, 1.0), (500.0 - BACKOFF, 1.0)], BACKOFF), 0.0, 46, 0.0)
        result = profile.frame_result(early, late, BACKOFF, THRESHOLD)
        first, second = result["groups"]
        expected = (first["weight"] * first["first_path"] + second["weight"] * second["first_path"]) / (
            first["weight"] + second["weight"])
        self.assertAlmostEqual(result["mean_path"], expected, places=9)
        self.assertGreater(first["weight"], 3.0 * second["weight"] / 2.0)
        self.assertAlmostEqual(result["kept_power"], first["kept_power"] + second["kept_power"], places=6)
        self.assertEqual(result["last_tap"], second["last_tap"])
        self.assertGreater(result["last_tap"], 400.0)
        self.assertFalse(result["outside"])

    def test_outside_in_either_group(self):
        early = group(40.0, range(0, 16))
        late = group(516.0, range(30, 45))
        result = profile.frame_result(early, late, BACKOFF, THRESHOLD)
        self.assertTrue(result["outside"])
        self.assertFalse(result["groups"][0]["outside"])

    def test_no_group_found(self):
        empty = profile.Group()
        flat = profile.Group()
        flat.add(np.ones(profile.POINTS), 0.0, 0, 0.0)
        result = profile.frame_result(empty, flat, BACKOFF, THRESHOLD)
        self.assertFalse(result["found"])
        self.assertEqual(result["count"], 1)
        self.assertEqual(result["offset"], 0.0)


if __name__ == "__main__":
    unittest.main()
