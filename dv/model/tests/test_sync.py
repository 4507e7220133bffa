import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import acq, channel, closed, frontend, loops, tx  # noqa: E402
from cupref import waveform as wf  # noqa: E402

LEAD = 12000.0
SAMPLE_RATE = 400e6


def record(cfo=0.0, snr_db=None, taps=((0.0, 1.0),), frames=2, decoy=None, seed=3, mods=("qpsk",), root=25):
    sent = tx.transmit(frames, list(mods), [root], 1)
    if decoy is not None:
        sent[decoy[0]].grid[decoy[1]] = tx.decoy_grid(np.random.default_rng(5), decoy[2])
    samples = np.concatenate([f.samples() for f in sent])
    return sent, channel.awgn_channel(samples, delay=LEAD + 0.3, cfo=cfo, snr_db=snr_db, taps=taps, seed=seed)


def attempt(rx_record, error, frame=1, taps=((0.0, 1.0),), window=1000, backoff=128, cfg=None, root=25):
    """Attempt on a frame's preamble with the prediction `error` samples early."""
    first = min(d for d, _ in taps)
    arrival = LEAD + 0.3 + frame * wf.FRAME_LEN + first
    predicted = arrival - first - error
    values = frontend.interpolate(rx_record, predicted + wf.CP_LEN - backoff + np.arange(wf.FFT_N))
    cfg = acq.Config(window=window) if cfg is None else cfg
    result = acq.attempt(rx_record, predicted, np.fft.fft(values), root, backoff, cfg)
    return result, arrival - predicted


class Acquisition(unittest.TestCase):
    def test_known_offsets(self):
        # a CFO shifts the ZC correlation in time, by about 2.7 samples per subcarrier for root 25
        for cfo, error, tolerance in ((0.0, 0.0, 0.05), (2.0e-5, 300.0, 0.3), (-1.5e-4, -650.25, 2.0)):
            _, rx_record = record(cfo=cfo)
            result, truth = attempt(rx_record, error)
            self.assertTrue(result.ok, result.as_dict())
            self.assertAlmostEqual(result.cfo, cfo, delta=2e-7)
            self.assertEqual(result.peak, int(round(truth)))
            self.assertAlmostEqual(result.timing, truth, delta=tolerance)

    def test_ten_db_with_echo(self):
        taps = ((0.0, 1.0), (20.0, 0.5j))
        _, rx_record = record(cfo=5e-6, snr_db=10, taps=taps)
        result, truth = attempt(rx_record, 120.0, taps=taps)
        self.assertTrue(result.ok, result.as_dict())
        self.assertAlmostEqual(result.cfo * SAMPLE_RATE, 2000.0, delta=500.0)
        self.assertAlmostEqual(result.timing, truth, delta=0.25)
        # the echo turns the slope towards the power centroid, 4 samples after the first path
        self.assertAlmostEqual(result.offset, 4.0, delta=0.5)

    def test_cfo_out_of_the_bins(self):
        # 0.39 subcarrier of CFO would move the phase slope by 1.2 samples for root 25
        _, rx_record = record(cfo=9.5e-5)
        result, truth = attempt(rx_record, 0.0)
        self.assertTrue(result.ok, result.as_dict())
        self.assertAlmostEqual(result.timing, truth, delta=0.05)
        self.assertAlmostEqual(result.offset, 0.0, delta=0.05)

    def test_no_alias_at_large_cfo(self):
        # without the bin shift, root 1404 at -0.6 subcarrier put the first path on the alias 252 samples early
        for cfo in (-0.6, 0.45, 0.8, -1.0):
            _, rx_record = record(cfo=cfo / wf.FFT_N, snr_db=25, root=1404)
            result, truth = attempt(rx_record, -80.0, backoff=70, root=1404)
            self.assertTrue(result.ok, result.as_dict())
            self.assertAlmostEqual(result.timing, truth, delta=0.25)
            self.assertAlmostEqual(result.offset, 0.0, delta=0.5)

    def test_no_copy_over_roots(self):
        # random roots, backoffs and delays at 0.31 to 0.97 subcarrier and 20 dB: the path, never a copy
        rng = np.random.default_rng(11)
        frame = tx.transmit(1, ["qpsk"], [25], 2)[0]
        for _ in range(20):
            root, backoff = int(rng.integers(1, wf.ZC_LEN)), int(rng.integers(16, 128))
            delay, cfo = rng.uniform(-10.0, 300.0), rng.uniform(0.31, 0.97) * rng.choice((-1.0, 1.0))
            grids = (frame.grid[127], wf.preamble_grid(root), frame.grid[1], frame.grid[2])
            sent = np.concatenate([tx.symbol_samples(g) for g in grids])
            rx = channel.awgn_channel(sent, delay=delay, cfo=cfo / wf.FFT_N, snr_db=20,
                                      seed=int(rng.integers(1 << 30)))
            predicted = float(wf.SYM_LEN)
            values = frontend.interpolate(rx, predicted + wf.CP_LEN - backoff + np.arange(wf.FFT_N))
            result = acq.attempt(rx, predicted, np.fft.fft(values), root, backoff, acq.Config(window=400))
            self.assertTrue(result.ok, result.as_dict())
            self.assertAlmostEqual(result.timing, delay, delta=0.5, msg=(root, backoff, delay, cfo))

    def test_shift_taps(self):
        lines = np.arange(-acq.HALF // 2, acq.HALF // 2)
        for e in (0.0, 0.3, -0.6, 1.0):
            taps = acq.shift_taps(e)
            gain = acq.dirichlet(2 * lines[:, None] + e - np.arange(-1, 2)[None, :]) @ taps / wf.FFT_N
            self.assertAlmostEqual(abs(gain[lines == 0][0]), 1.0, delta=3e-3)
            self.assertLess(np.max(np.abs(gain[lines != 0])), 0.03)
        self.assertTrue(np.allclose(acq.shift_taps(0.0), [0.0, 1.0, 0.0]))

    def test_first_path_before_stronger_echo(self):
        # a path at half the peak's power 30 samples early is the arrival, not the peak
        taps = ((0.0, 0.7), (30.0, 1.0))
        _, rx_record = record(taps=taps)
        result, truth = attempt(rx_record, 0.0, taps=taps)
        self.assertTrue(result.ok, result.as_dict())
        self.assertEqual(result.peak, int(round(truth)) + 30)
        self.assertAlmostEqual(result.timing, truth, delta=0.05)

    def test_peak_test(self):
        # peak 100 at offset 5 over a floor of 1, neighbours left out of the mean, a larger lag outside W
        backoff = 128
        power = np.ones(acq.HALF)
        lag = backoff + 5
        power[lag - 1:lag + 2] = (80.0, 100.0, 60.0)
        power[backoff - 601] = 200.0
        product = np.fft.fft(np.tile(np.sqrt(power), 2))
        # 100 * 2045 / 2244 = 91.1319 against Q8.8 thresholds 23329 and 23330
        for threshold, expected in ((23329, True), (23330, False)):
            peak = acq.cir_peak(product, backoff, acq.Config(window=600, peak_threshold=threshold))
            self.assertEqual((peak["offset"], peak["ok"]), (5, expected))
            self.assertAlmostEqual(peak["below"], 80.0)

    def test_peak_fraction(self):
        for powers, expected in (((1, 4, 1), 0.0), ((0, 4, 2), 1 / 6), ((4, 4, 0), -0.5), ((0, 1, 3), 0.5),
                                 ((2, 2, 2), 0.0)):
            self.assertAlmostEqual(acq.peak_fraction(*powers), expected)

    def test_noise_alone(self):
        rng = np.random.default_rng(7)
        noise = (rng.standard_normal(1_300_000) + 1j * rng.standard_normal(1_300_000)) * 0.01
        values = noise[700_000:700_000 + wf.FFT_N]
        result = acq.attempt(noise, 699_488.0, np.fft.fft(values), 25, 128, acq.Config())
        self.assertFalse(result.ok)
        self.assertFalse(result.ac_ok)
        self.assertFalse(result.peak_ok)

    def test_decoy_outside_gate(self):
        # symbol 127 of frame 0 is preamble-like and 6 dB stronger, 4,608 samples ahead
        _, rx_record = record(snr_db=15, decoy=(0, 127, 6.0))
        result, truth = attempt(rx_record, 0.0)
        self.assertTrue(result.ok, result.as_dict())
        self.assertTrue(0 <= result.plateau <= acq.PLATEAU, result.as_dict())
        self.assertAlmostEqual(result.timing, truth, delta=1.0)

    def test_decoy_inside_gate(self):
        # a prediction 3,800 samples early puts the decoy's plateau in the gate and the preamble outside
        _, rx_record = record(snr_db=15, decoy=(0, 127, 6.0))
        result, _ = attempt(rx_record, 3800.0)
        self.assertTrue(result.ac_ok)
        self.assertTrue(-808 <= result.plateau <= -808 + acq.PLATEAU, result.as_dict())
        self.assertFalse(result.ok, result.as_dict())

    def test_decoy_is_periodic(self):
        x = tx.symbol_samples(tx.decoy_grid(np.random.default_rng(1), 0.0))
        self.assertTrue(np.allclose(x[:wf.SYM_LEN - 2048], x[2048:]))
        data = tx.transmit(1, ["qpsk"], [25], 1)[0].samples()[wf.SYM_LEN:2 * wf.SYM_LEN]
        self.assertAlmostEqual(np.mean(np.abs(x) ** 2) / np.mean(np.abs(data) ** 2),
                               3200.0 / (2933 + 267 * 16.0 / 9.0), delta=0.01)


def drive(loop, offsets, delay=2):
    """Frequency loop against a true offset per symbol, the phase kept from the start."""
    return loops.closed_loop_response(loop, offsets, delay)


def locked_loop(regs=None, gear=0):
    loop = loops.Loops(loops.Config(regs))
    loop.locked = True
    loop.waiting = False
    loop.freq_updates = loop.timing_updates = sum(loop.cfg.schedule[:gear])
    return loop


class TrackingLoops(unittest.TestCase):
    def test_gains_of_the_reset_gears(self):
        cfg = loops.Config()
        self.assertEqual(cfg.fl_shifts, [[4, 8, 14], [5, 10, 16], [6, 12, 18], [7, 14, 20]])
        self.assertEqual(cfg.tl_shifts, [[4, 8], [5, 10], [6, 12], [8, 16]])
        self.assertEqual(cfg.schedule, [16, 64, 256])
        self.assertEqual((cfg.lock_threshold, cfg.lock_count, cfg.lol_threshold, cfg.lol_count), (4.0, 8, 1.0, 16))

    def test_frequency_step(self):
        # a 1 kHz step: the correction settles on it and the phase error returns to zero
        offset = 1000.0 / SAMPLE_RATE
        for gear in range(4):
            loop = locked_loop(dict(GEAR_SCHED0=0xFFFFFFFF, GEAR_SCHED1=0xFFFF) if gear == 0 else None, gear)
            errors, outputs = drive(loop, np.full(4000 * (gear + 1), offset))
            self.assertAlmostEqual(outputs[-1] / offset, 1.0, delta=1e-3, msg=f"gear {loop.gear()}")
            self.assertLess(abs(errors[-1]), 1e-4)

    def test_frequency_ramp(self):
        # 6 kHz/s: a third-order loop leaves no phase error beyond the CPE's LSB and leads by the loop delay
        rate = 6000.0 / SAMPLE_RATE * wf.SYM_LEN / SAMPLE_RATE
        loop = locked_loop(dict(GEAR_SCHED0=0xFFFFFFFF, GEAR_SCHED1=0xFFFF))
        offsets = 1e-6 + rate * np.arange(6000)
        errors, outputs = drive(loop, offsets)
        self.assertLess(np.max(np.abs(errors[-500:])), 2.0 ** -16)
        self.assertAlmostEqual(np.mean(outputs[-500:] - offsets[-500:]) / rate, 2.0, delta=0.05)

    def test_timing_step_and_ramp(self):
        for speed in (0.0, 1e-3):
            loop = locked_loop(dict(GEAR_SCHED0=0xFFFFFFFF, GEAR_SCHED1=0xFFFF))
            applied = [0.0, 0.0]
            for k in range(3000):
                target = 2.5 + speed * k
                disc = target - applied[-2]
                loop.update(0.0, disc, 1.0, 0.0)
                applied.append(loop.delay)
            self.assertLess(abs(disc), 1.0 / 256)

    def test_hold_bits(self):
        loop = locked_loop(dict(LOOP_CTRL=3))
        loop.update(0.01, 0.5, 1.0, 0.1)
        self.assertEqual((loop.frequency(), loop.delay), (0.0, 0.0))
        loop = locked_loop(dict(LOOP_CTRL=1))
        loop.update(0.01, 0.5, 1.0, 0.1)
        self.assertEqual(loop.frequency(), 0.0)
        self.assertGreater(loop.delay, 0.0)

    def test_lock_and_loss(self):
        loop = loops.Loops(loops.Config())
        for n in range(8):
            self.assertFalse(loop.locked)
            loop.update(0.0, 0.0, 4.0, 1.0)
        self.assertTrue(loop.locked)
        for n in range(15):
            self.assertIsNone(loop.update(0.0, 0.0, 0.99, 1.0))
        self.assertTrue(loop.locked)
        self.assertEqual(loop.update(0.0, 0.0, 0.99, 1.0), "lost")
        self.assertFalse(loop.locked)

    def test_weak_record_moves_nothing(self):
        # a record below the loss-of-lock threshold leaves both loops and the gear counts as they were
        loop = locked_loop()
        for n in range(20):
            loop.update(0.01, 0.5, 4.0, 1.0)
        state = (loop.frequency(), loop.delay, loop.freq_rate, loop.delay_rate, loop.freq_updates, loop.timing_updates)
        loop.update(0.02, 3.0, 0.99, 1.0)
        self.assertEqual(state, (loop.frequency(), loop.delay, loop.freq_rate, loop.delay_rate, loop.freq_updates,
                                 loop.timing_updates))
        self.assertEqual(loop.bad, 1)
        loop.update(0.02, 3.0, 1.0, 1.0)
        self.assertNotEqual(state[:2], (loop.frequency(), loop.delay))

    def test_gear_schedule(self):
        # gears follow the updates in TRACK, a held loop does not count, a zero length skips a gear
        loop = loops.Loops(loops.Config(dict(GEAR_SCHED0=(0 << 16) | 3, GEAR_SCHED1=2, LOOP_CTRL=2)))
        gears = []
        for n in range(7):
            gears.append(loop.gear_of(loop.freq_updates))
            loop.update(0.0, 0.0, 1.0, 1.0)
        self.assertEqual(gears, [0, 0, 0, 2, 2, 3, 3])
        self.assertEqual(loop.timing_updates, 0)
        loop.leave_track()
        self.assertEqual(loop.gear(), 0)

    def test_acquisition_adds(self):
        loop = locked_loop()
        for n in range(20):
            loop.update(0.01, 0.5, 4.0, 1.0)
        fcw, delay, rate, speed = loop.frequency(), loop.delay, loop.freq_rate, loop.delay_rate
        loop.add_acquisition(2e-6, -1.5)
        self.assertAlmostEqual(loop.frequency(), fcw + 2e-6)
        self.assertEqual(loop.freq, loop.frequency())
        self.assertAlmostEqual(loop.delay, delay - 1.5)
        self.assertEqual((loop.freq_rate, loop.delay_rate), (rate, speed))

    def test_normalized_gains(self):
        # per symbol, error in cycles: a = 2.25 * 2^-K1, b = 1.125 * 2^-K2, c = 0.28125 * 2^-K3
        loop = locked_loop(dict(GEAR_SCHED0=0xFFFFFFFF, GEAR_SCHED1=0xFFFF))
        loop.update(2.0 ** -10, 1.0, 4.0, 1.0)
        sym = wf.SYM_LEN
        self.assertAlmostEqual(loop.freq_rate * sym / 2.0 ** -10, 0.28125 * 2.0 ** -14)
        self.assertAlmostEqual((loop.freq - loop.freq_rate) * sym / 2.0 ** -10, 1.125 * 2.0 ** -8)
        self.assertAlmostEqual((loop.frequency() - loop.freq) * sym / 2.0 ** -10, 2.25 * 2.0 ** -4)
        self.assertAlmostEqual(loop.delay_rate, 2.0 ** -9)
        self.assertAlmostEqual(loop.delay - loop.delay_rate, 2.0 ** -4)


class FirstResultStep(unittest.TestCase):
    BACKOFF = 32.0

    def waiting_loop(self, regs=None):
        loop = loops.Loops(loops.Config(regs))
        for n in range(20):
            self.assertIsNone(loop.update(0.0, 2.5, 4.0, 1.0))
        return loop

    def test_wait_moves_nothing(self):
        # records enter the frame's sum, but delay, rate, gear count and timing detector stay
        loop = self.waiting_loop()
        self.assertTrue(loop.waiting)
        self.assertEqual((loop.delay, loop.delay_rate, loop.timing_updates, loop.timing_moves), (0.0, 0.0, 0, 0))
        self.assertEqual(loop.timing_detector.good + loop.timing_detector.bad, 0)
        self.assertEqual(loop.offset_records, 20)
        self.assertGreater(loop.freq_updates, 0)

    def test_step_two_frames_after_the_result(self):
        loop = self.waiting_loop()
        self.assertIsNone(loop.frame_result(True, self.BACKOFF + 3.25, self.BACKOFF, False, frame=4))
        self.assertAlmostEqual(loop.offset, 2.5 - 3.25)
        self.assertIsNone(loop.take_step(5, True))
        self.assertTrue(loop.waiting)
        self.assertEqual(loop.take_step(6, True), 3.25)
        self.assertEqual((loop.delay, loop.delay_rate, loop.timing_moves, loop.waiting), (3.25, 0.0, 0, False))
        self.assertIsNone(loop.take_step(6, True))
        loop.update(0.0, 2.0, 4.0, 1.0)
        self.assertNotEqual(loop.delay, 3.25)

    def test_only_the_first_result_steps(self):
        loop = self.waiting_loop()
        loop.frame_result(True, self.BACKOFF + 3.25, self.BACKOFF, False, frame=0)
        loop.update(0.0, 0.0, 4.0, 1.0)
        loop.frame_result(True, self.BACKOFF + 1.0, self.BACKOFF, False, frame=1)
        self.assertEqual(loop.take_step(2, True), 3.25)
        self.assertIsNone(loop.take_step(3, True))
        self.assertEqual(loop.delay, 3.25)

    def test_step_dropped_outside_track(self):
        # the loop keeps waiting, and the next result gives the step one frame later
        loop = self.waiting_loop()
        loop.frame_result(True, self.BACKOFF + 3.25, self.BACKOFF, False, frame=0)
        loop.update(0.0, 0.0, 4.0, 1.0)
        loop.frame_result(True, self.BACKOFF + 1.0, self.BACKOFF, False, frame=1)
        self.assertIsNone(loop.take_step(2, False))
        self.assertTrue(loop.waiting)
        self.assertEqual(loop.delay, 0.0)
        self.assertEqual(loop.take_step(3, True), 1.0)

    def test_no_step_without_a_kept_tap(self):
        loop = self.waiting_loop()
        loop.frame_result(False, 0.0, self.BACKOFF, False, frame=0)
        self.assertIsNone(loop.take_step(2, True))
        self.assertTrue(loop.waiting)

    def test_acquisition_ends_the_wait(self):
        loop = self.waiting_loop()
        loop.frame_result(True, self.BACKOFF + 3.25, self.BACKOFF, False, frame=0)
        loop.add_acquisition(0.0, 0.5, offset=1.0)
        self.assertFalse(loop.waiting)
        self.assertIsNone(loop.take_step(2, True))
        self.assertEqual(loop.delay, 0.5)

    def test_timing_hold_makes_no_step(self):
        loop = self.waiting_loop(dict(LOOP_CTRL=2))
        loop.frame_result(True, self.BACKOFF + 3.25, self.BACKOFF, False, frame=0)
        self.assertIsNone(loop.take_step(2, True))
        self.assertEqual(loop.delay, 0.0)

    def test_step_keeps_later_loop_moves(self):
        # a step inserted before a later update moves that update's value too
        delay = closed.Steps()
        delay.set(100.0, 0.5)
        delay.set(200.0, 0.75)
        delay.add(150.0, 3.0)
        self.assertEqual(list(delay(np.array([99.0, 149.0, 150.0, 199.0, 200.0]))), [0.0, 0.5, 3.5, 3.5, 3.75])


class ClosedLoopReceiver(unittest.TestCase):
    def test_acquire_then_track(self):
        # acquisition takes out 8 kHz and 3 samples, then the loops hold a 4 kHz/s ramp
        frames = 3
        sent = tx.transmit(frames, ["16qam"], [25], 2)
        samples = np.concatenate([f.samples() for f in sent])
        rate = 4000.0 / SAMPLE_RATE / SAMPLE_RATE
        n = np.arange(samples.size + 30000)
        base = channel.awgn_channel(samples, delay=LEAD + 0.3, snr_db=20, seed=4, length=n.size)
        cfo = 8000.0 / SAMPLE_RATE + rate * n
        rx_record = base * np.exp(2j * np.pi * np.cumsum(cfo))
        cfgs = [dict(modulation="16qam", zc_root=25, backoff=128, llr_scale=64, wiener_set=0)] * frames
        receiver = closed.ClosedLoop(rx_record, n.astype(float), 0.0, np.zeros_like,
                                     lambda t: np.full_like(t, LEAD + 3.3), cfgs, loops.Config(), acq.Config(),
                                     bypass=False)
        results = receiver.run()
        self.assertTrue(receiver.attempts[0].ok)
        self.assertEqual(receiver.attempts[0].frame, 0)
        self.assertAlmostEqual(receiver.attempts[0].timing, -3.0, delta=0.3)
        self.assertEqual({r.frame for r in results}, {1, 2})
        late = [r for r in results if r.frame == 2]
        residual = [(cfo[int(r.window_start)] - r.loop_freq) * SAMPLE_RATE for r in late]
        self.assertLess(np.sqrt(np.mean(np.square(residual))), 200.0)
        self.assertLess(np.sqrt(np.mean([(r.loop_delay + 3.0) ** 2 for r in late])), 1.0 / 16.0)

    def switch_record(self, behind, path, cfo=0.0, frames=3):
        """Part of a record that starts on a switch slot, frame 1 predicted `behind` samples before it
        and its path `path` samples after the prediction."""
        sent = tx.transmit(frames, ["qpsk"], [25], 6)
        samples = np.concatenate([f.samples() for f in sent])
        start = int(LEAD + wf.FRAME_LEN + np.floor(behind))
        full = channel.awgn_channel(samples, delay=LEAD + path, cfo=cfo, snr_db=22, seed=8)
        times = np.arange(full.size - start, dtype=float) + start + (behind - np.floor(behind))
        return full[start:], times

    def switch_receiver(self, part, times, backoff):
        cfgs = [dict(modulation="qpsk", zc_root=25, backoff=backoff, llr_scale=64, wiener_set=0)] * 3
        return closed.ClosedLoop(part, times, 0.0, np.zeros_like, lambda t: np.full_like(t, LEAD), cfgs,
                                 loops.Config(), acq.Config(), bypass=False, anchor=0)

    def test_prediction_after_a_switch(self):
        # the first prediction names a frame that starts at most 1,000 samples before ceil(u)
        for behind, named in ((999.3, True), (999.7, True), (1000.2, False), (-30.0, True)):
            part, times = self.switch_record(behind, 0.0, frames=2)
            receiver = self.switch_receiver(part, times, 32)
            self.assertEqual(receiver.first_sample, wf.FRAME_LEN + int(np.ceil(behind)) + closed.ANCHOR_LEAD)
            self.assertEqual(receiver.predicted_frame(1), named, behind)
            self.assertFalse(receiver.predicted_frame(0))

    def test_attempt_on_a_window_cut_by_a_switch(self):
        # frame 1 predicted 195 samples before the switch at backoff 288, its path 366 samples late and 0.15
        # subcarrier off: the window's first 35 samples precede the first emitted sample and are zeros, the
        # attempt on frame 1 succeeds, and frame 2's preamble starts the comb
        part, times = self.switch_record(195.0, 366.0, cfo=0.15 / wf.FFT_N)
        receiver = self.switch_receiver(part, times, 288)
        values, head = receiver.preamble_window(1, 288)
        self.assertEqual(head, 35)
        self.assertTrue(np.all(values[:head] == 0) and np.all(np.abs(values[head:head + 64]) > 0))
        results = receiver.run()
        first = receiver.attempts[0]
        self.assertEqual((first.frame, first.partial, first.ok), (1, 35, True), first.as_dict())
        self.assertAlmostEqual(first.timing, 366.0, delta=0.25)
        self.assertAlmostEqual(first.cfo * wf.FFT_N, 0.15, delta=0.01)
        self.assertEqual({r.frame for r in results}, {2})
        self.assertEqual(len(results), wf.DATA_SYMS)


if __name__ == "__main__":
    unittest.main()
