import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import files, targets  # noqa: E402

POLLS = 400
SETTLE = 100


def loop_table(residual_hz=0.0, noise_hz=0.0, timing=0.0, timing_noise=0.0, mode=3, locked=True, seed=1):
    rng = np.random.default_rng(seed)
    truth_hz = 300000.0 + 6000.0 * np.arange(POLLS) * 11.52e-6
    eph_fcw = np.round((truth_hz - 20000.0) / 400e6 * 2 ** 48).astype(np.int64)
    fl = np.round((20000.0 - residual_hz - noise_hz * rng.standard_normal(POLLS)) / 400e6 * 2 ** 48)
    truth_delay = 80000.0 + 0.01 * np.arange(POLLS)
    eph_delay = np.round((truth_delay + 0.4) * 2 ** 40).astype(np.int64)
    tl = np.round((-0.4 + timing + timing_noise * rng.standard_normal(POLLS)) * 2 ** 40).astype(np.int64)
    as_object = dict(cycle=np.arange(POLLS) * 4608, mode=np.full(POLLS, mode), loop_status=np.full(POLLS, int(locked)),
                     fl_corr=fl.astype(np.int64), tl_corr=tl, eph_t=np.arange(POLLS) * 4608 * 65536,
                     eph_fcw=eph_fcw, eph_delay=eph_delay, sat=np.zeros(POLLS))
    table = {k: np.array([int(x) for x in v], dtype=object) for k, v in as_object.items()}
    table["truth_hz"] = truth_hz
    table["truth_delay"] = truth_delay
    return table


def met_table(error=0.0, frames=4, snr=(1000, 100), evm=(10, 1000), profile=(1 << 8) | 31):
    truth = np.arange(frames) * 589824 * 65536 + 123456
    arrival = truth + int(round(error * 65536))
    found = np.full(frames, profile, dtype=object)
    return dict(cycle=np.array([SETTLE * 4608 + 100 + 589824 * f for f in range(frames)], dtype=object),
                met_frame=np.array([(1 << 31) | f for f in range(frames)], dtype=object),
                arrival_t=arrival.astype(object), cfo=np.zeros(frames, dtype=object),
                ppow=np.full(frames, snr[0], dtype=object), nvar=np.full(frames, snr[1], dtype=object),
                evm_err=np.full(frames, evm[0], dtype=object), evm_ref=np.full(frames, evm[1], dtype=object),
                drop=np.zeros(frames, dtype=object), gap=np.zeros(frames, dtype=object),
                truth_arrival_t=truth.astype(object), truth_hz=np.zeros(frames), sat=np.zeros(frames, dtype=object),
                first_path=np.full(frames, 32 << 16, dtype=object), last_tap=np.full(frames, 72 << 16, dtype=object),
                kept_power=np.full(frames, 5000, dtype=object), profile=found)


class Cfo(unittest.TestCase):
    def test_limits(self):
        figures, failures = targets.check_cfo(loop_table(noise_hz=150.0), SETTLE)
        self.assertEqual(failures, [])
        self.assertAlmostEqual(figures["rms_hz"], 150.0, delta=15.0)
        _, failures = targets.check_cfo(loop_table(residual_hz=200.0, noise_hz=100.0), SETTLE)
        self.assertEqual(len(failures), 1)

    def test_missing_or_unlocked(self):
        self.assertEqual(len(targets.check_cfo(None, SETTLE)[1]), 1)
        self.assertEqual(len(targets.check_cfo(loop_table(locked=False), SETTLE)[1]), 1)
        self.assertEqual(len(targets.check_cfo(loop_table(mode=4), SETTLE)[1]), 1)


class Arrival(unittest.TestCase):
    def test_metric_judged(self):
        figures, failures = targets.check_arrival(met_table(0.03), loop_table(timing_noise=0.04), SETTLE)
        self.assertEqual(failures, [], figures)
        self.assertAlmostEqual(figures["met_rms"], 0.03, delta=1e-4)
        _, failures = targets.check_arrival(met_table(0.07), loop_table(), SETTLE)
        self.assertEqual(len(failures), 1)

    def test_window_delay_reported(self):
        # a loop that holds the window 0.08 samples off gives a figure, not a failure
        figures, failures = targets.check_arrival(met_table(), loop_table(timing=0.08), SETTLE)
        self.assertEqual(failures, [])
        self.assertAlmostEqual(figures["window_delay_rms"], 0.08, delta=1e-3)

    def test_missing_or_invalid(self):
        self.assertEqual(len(targets.check_arrival(None, loop_table(), SETTLE)[1]), 1)
        table = met_table()
        table["met_frame"] = np.array([f & 0xFFFF for f in table["met_frame"]], dtype=object)
        self.assertEqual(len(targets.check_arrival(table, loop_table(), SETTLE)[1]), 1)


    def test_no_arrival(self):
        # a set without ARRIVAL_VALID must read 0 in MET_ARRIVAL and is left out of the figure
        table = met_table(0.03)
        table["profile"][1] = 31
        table["arrival_t"][1] = 0
        figures, failures = targets.check_arrival(table, loop_table(), SETTLE)
        self.assertEqual(failures, [])
        self.assertEqual(figures["frames"], 3)
        table["arrival_t"][1] = 5
        self.assertEqual(len(targets.check_arrival(table, loop_table(), SETTLE)[1]), 1)


class Profile(unittest.TestCase):
    def model(self, found=True, outside=False, count=31):
        return [dict(frame=f, mode="track", count=count, found=found, outside=outside, first_path=32.0,
                     last_tap=72.0) for f in range(4)]

    def test_flags_against_model(self):
        _, failures = targets.check_profile(met_table(), loop_table(), SETTLE, self.model())
        self.assertEqual(failures, [])
        _, failures = targets.check_profile(met_table(), loop_table(), SETTLE, self.model(outside=True))
        self.assertEqual(len(failures), 4)
        # counts that differ leave the flags unjudged
        _, failures = targets.check_profile(met_table(), loop_table(), SETTLE, self.model(found=False, count=30))
        self.assertEqual(failures, [])

    def test_expected_frames(self):
        table = met_table(profile=31)
        _, failures = targets.check_profile(table, loop_table(), SETTLE, [], expect_none=[2])
        self.assertEqual(failures, [])
        _, failures = targets.check_profile(met_table(), loop_table(), SETTLE, [], expect_none=[2])
        self.assertEqual(len(failures), 1)
        _, failures = targets.check_profile(met_table(), loop_table(), SETTLE, [], expect_outside=[1, 7])
        self.assertEqual(len(failures), 2)


class Holdover(unittest.TestCase):
    def test_track_to_holdover(self):
        loop = loop_table()
        loop["mode"][300:] = 4
        figures, failures = targets.check_holdover(loop, dict(LOCK_LOST_COUNT=1), ["freq"], "freq")
        self.assertEqual(failures, [], figures)
        _, failures = targets.check_holdover(loop, dict(LOCK_LOST_COUNT=1), ["snr"], "freq")
        self.assertEqual(len(failures), 1)
        _, failures = targets.check_holdover(loop_table(), dict(LOCK_LOST_COUNT=0), [], None)
        self.assertEqual(len(failures), 2)


class Prefix(unittest.TestCase):
    def table(self, offsets):
        n = len(offsets)
        offsets = np.array(offsets, dtype=float)
        early = 0.0 - (offsets - 128)
        late = (512 - 128 + offsets) - 24.0
        return dict(cycle=np.arange(n), frame=np.zeros(n), symbol=np.arange(n), backoff=np.full(n, 128),
                    mode=np.full(n, 3), block_delay=100.0 + offsets, truth_delay=np.full(n, 100.0),
                    offset=offsets, early=early, late=late, ok=(early >= 0) & (late >= 0))

    def test_margins(self):
        ranges = [(0.0, 24.0)]
        figures, failures = targets.check_prefix(self.table([0.0, 50.0, -300.0]), ranges, lambda c: 0)
        self.assertEqual(failures, [])
        self.assertAlmostEqual(figures["min_margin"], 60.0)
        _, failures = targets.check_prefix(self.table([0.0, 130.0]), ranges, lambda c: 0)
        self.assertEqual(len(failures), 1)
        # the first window after the entry into SYNC was placed before the acquisition result
        table = self.table([0.0, 130.0, 0.0, 10.0])
        table["mode"][:2] = (1, 2)
        figures, failures = targets.check_prefix(table, ranges, lambda c: 0)
        self.assertEqual((failures, figures["symbols"]), ([], 2))
        table = self.table([0.0, 10.0])
        table["late"][1] += 1.0
        _, failures = targets.check_prefix(table, ranges, lambda c: 0)
        self.assertEqual(len(failures), 1)
        self.assertEqual(len(targets.check_prefix(None, ranges, lambda c: 0)[1]), 1)


class Metrics(unittest.TestCase):
    class Symbol:
        def __init__(self, frame, snr_linear):
            self.frame, self.modulation = frame, "qpsk"
            self.ppow, self.nvar = snr_linear, 1.0
            self.x = np.array([0.8 + 0.7j, -0.7 - 0.7j]) / np.sqrt(2)

    def test_against_model(self):
        results = [self.Symbol(f, 10.0) for f in range(4)]
        evm = targets.frame_reference(results)[0]
        ratio = evm["err"] / evm["ref"]
        figures, failures = targets.check_metrics(met_table(snr=(1000, 100), evm=(int(ratio * 1e6), 1000000)),
                                                  loop_table(), SETTLE, results, None)
        self.assertEqual(failures, [], figures)
        _, failures = targets.check_metrics(met_table(snr=(1000, 80), evm=(int(ratio * 1e6), 1000000)),
                                            loop_table(), SETTLE, results, None)
        self.assertEqual(len(failures), 4)
        _, failures = targets.check_metrics(met_table(error=0.5, snr=(1000, 100), evm=(int(ratio * 1e6), 1000000)),
                                            loop_table(), SETTLE, results, None)
        self.assertEqual(len(failures), 4)
        self.assertEqual(len(targets.check_metrics(None, None, SETTLE, results, None)[1]), 1)

    def test_arrival_against_model(self):
        # the model's arrival 0.01 sample from the block's passes, 0.03 fails, a missing frame fails
        results = [self.Symbol(f, 10.0) for f in range(4)]
        evm = targets.frame_reference(results)[0]
        table = met_table(snr=(1000, 100), evm=(int(evm["err"] / evm["ref"] * 1e6), 1000000))
        truth = [int(t) / 65536 for t in table["truth_arrival_t"]]
        near, far = ([dict(frame=f, arrival_t=t + shift) for f, t in enumerate(truth)] for shift in (0.01, 0.03))
        for model, count in ((near, 0), (far, 4)):
            figures, failures = targets.check_metrics(table, loop_table(), SETTLE, results, None, model)
            self.assertEqual(len(failures), count, figures)
        _, failures = targets.check_metrics(table, loop_table(), SETTLE, results, None, near[1:])
        self.assertEqual(failures, ["metrics: frame 0 has no arrival in the model"])
        figures, _ = targets.check_arrival(table, loop_table(), SETTLE, far)
        self.assertAlmostEqual(figures["model_rms"], 0.03)


class SlotTimes(unittest.TestCase):
    def test_steered_time_base(self):
        # lines every 256 cycles at 10 ppm fast, a step at cycle 1000, linear past both ends
        import check_top  # noqa: E402

        cycles = np.array([0, 256, 512, 768, 999, 1000, 1256], dtype=np.int64)
        t = cycles * (1 + 1e-5)
        t[5:] += 3.0
        times = check_top.slot_times((cycles, t), 0, 1400)
        self.assertAlmostEqual(times[100], 100 * (1 + 1e-5))
        self.assertAlmostEqual(times[1100] - times[1000], 100 * (1 + 1e-5))
        self.assertAlmostEqual(times[1300], t[-1] + 44)
        self.assertTrue(np.array_equal(check_top.slot_times(None, 50, 60), np.arange(10.0)))


class Readers(unittest.TestCase):
    def test_loop_file(self):
        path = pathlib.Path(sys.argv[0]).resolve().parent / "__loop_reader.txt"
        path.write_text("100 3 1 -5 7 655360 -281474976710656 1099511627776 -2.5 80000.25 0 -65536\n")
        try:
            table = files.read_loop(path)
        finally:
            path.unlink()
        self.assertEqual(int(table["eph_fcw"][0]), -(1 << 48))
        self.assertEqual(int(table["tl_offset"][0]), -65536)
        self.assertAlmostEqual(float(targets.residual_hz(table)[0]), -2.5 + 400e6 * (1 + 5 / 2 ** 48), delta=1e-3)
        self.assertAlmostEqual(float(targets.loop_timing_error(table)[0]), 1.0 + 7 / 2 ** 40 - 80000.25)


if __name__ == "__main__":
    unittest.main()
