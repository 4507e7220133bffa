import numpy as np

from . import acq
from . import waveform as wf

GEARS = 4

# Extra right shifts between a gear's K field and its gain: frequency gains in
# cycles per sample per cycle of CPE, timing gains in samples per sample of
# discriminator.
FL_PROP_SHIFT = 11
FL_INT_SHIFT = 12
FL_RATE_SHIFT = 14
TL_PROP_SHIFT = 0
TL_INT_SHIFT = 1


def _fields(word, positions):
    return [(word >> p) & 0x1F for p in positions]


class Config:
    """Tracking-loop registers, reset values of the interface specification by default."""

    def __init__(self, regs=None):
        regs = {} if regs is None else regs
        control = regs.get("LOOP_CTRL", 0)
        self.freq_hold = bool(control & 1)
        self.timing_hold = bool(control & 2)
        fl = [regs.get(f"FL_GEAR{g}", d) for g, d in enumerate((0x000E0804, 0x00100A05, 0x00120C06, 0x00140E07))]
        tl = [regs.get(f"TL_GEAR{g}", d) for g, d in enumerate((0x00000804, 0x00000A05, 0x00000C06, 0x00001008))]
        self.fl_shifts = [_fields(w, (0, 8, 16)) for w in fl]
        self.tl_shifts = [_fields(w, (0, 8)) for w in tl]
        sched0 = regs.get("GEAR_SCHED0", 0x00400010)
        sched1 = regs.get("GEAR_SCHED1", 0x00000100)
        self.schedule = [sched0 & 0xFFFF, (sched0 >> 16) & 0xFFFF, sched1 & 0xFFFF]
        lock = regs.get("LOCK_CFG", 0x00080400)
        lol = regs.get("LOL_CFG", 0x00100100)
        self.lock_threshold, self.lock_count = (lock & 0xFFFF) / 256.0, (lock >> 16) & 0xFF
        self.lol_threshold, self.lol_count = (lol & 0xFFFF) / 256.0, (lol >> 16) & 0xFF
        self.freq_detector = detector_settings(regs.get("FL_LOCK_CFG", 0x00080100),
                                               regs.get("FL_LOL_CFG", 0x00082000), 2.0 ** 16)
        self.timing_detector = detector_settings(regs.get("TL_LOCK_CFG", 0x00080200),
                                                 regs.get("TL_LOL_CFG", 0x00100800), 256.0)


def detector_settings(lock, lol, scale):
    """Lock threshold and count, loss-of-lock threshold and count of a loop detector's registers."""
    return (lock & 0xFFFF) / scale, (lock >> 16) & 0xFF, (lol & 0xFFFF) / scale, (lol >> 16) & 0xFF


class Detector:
    """Lock and loss of lock on a loop's error magnitude, both counted in records in a row."""

    def __init__(self, lock_threshold, lock_count, lol_threshold, lol_count):
        self.lock_threshold, self.lock_count = lock_threshold, max(lock_count, 1)
        self.lol_threshold, self.lol_count = lol_threshold, max(lol_count, 1)
        self.clear()

    def clear(self):
        self.locked = False
        self.good = 0
        self.bad = 0

    def update(self, magnitude):
        """One qualified record. Returns True on loss of lock."""
        self.good = self.good + 1 if magnitude <= self.lock_threshold else 0
        self.bad = self.bad + 1 if magnitude > self.lol_threshold else 0
        if self.good >= self.lock_count:
            self.locked = True
        return self.bad >= self.lol_count


class Loops:
    """Third-order frequency loop on the CPE and second-order timing loop on the pilot delay."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.freq_detector = Detector(*cfg.freq_detector)
        self.timing_detector = Detector(*cfg.timing_detector)
        self.reset()

    def reset(self):
        self.freq = 0.0  # cycles per sample, integral path
        self.freq_out = 0.0  # cycles per sample, added to the ephemeris FCW
        self.freq_rate = 0.0  # cycles per sample per symbol
        self.delay = 0.0  # samples, added to the predicted delay
        self.delay_rate = 0.0  # samples per symbol
        self.offset = 0.0  # b, samples
        self.offset_sum = 0.0
        self.offset_records = 0
        self.locked = False
        self.good = 0
        self.bad = 0
        self.freq_updates = 0
        self.timing_updates = 0
        self.timing_moves = 0
        self.lost_count = 0
        self.lost_by = None
        self.waiting = True  # the timing loop steers only once b is known
        self.step = None  # pending (frame, samples) of the first result
        self.next_step = None
        self.freq_detector.clear()
        self.timing_detector.clear()

    def enter_holdover(self):
        """The frequency loop drops the proportional term of its last, noisy record."""
        self.freq_out = self.freq
        self.leave_track()

    def leave_track(self):
        """Mode left TRACK: gear counts and locks restart at the next entry."""
        self.freq_updates = 0
        self.timing_updates = 0
        self.locked = False
        self.good = 0
        self.bad = 0
        self.freq_detector.clear()
        self.timing_detector.clear()

    def gear_of(self, count):
        for g, length in enumerate(self.cfg.schedule):
            if count < length:
                return g
            count -= length
        return GEARS - 1

    def gear(self):
        return self.gear_of(self.freq_updates)

    def add_acquisition(self, cfo, timing, offset=None):
        self.freq_out += cfo
        self.freq = self.freq_out
        self.delay += timing
        if offset is not None:
            self.offset = offset
        self.offset_sum = 0.0
        self.offset_records = 0
        self.waiting = False
        self.step = None
        self.next_step = None

    def frame_result(self, found, mean_path, backoff, outside, frame=None):
        """A frame's profile result with its mean first path d_m. Returns 'lost' when a kept tap lies outside
        the window's span.

        While the timing loop waits, the result that replaces b also gives a step of d_m - B, due at the
        commit of frame + 2. The result of the next frame is ready only after that commit, so it is kept
        aside in case the step is dropped."""
        if found and self.offset_records:
            self.offset = acq.wrap_offset(self.offset_sum / self.offset_records - (mean_path - backoff))
            if self.waiting and not self.cfg.timing_hold and frame is not None:
                if self.step is None:
                    self.step = (frame + 2, mean_path - backoff)
                elif self.next_step is None:
                    self.next_step = (frame + 2, mean_path - backoff)
        self.offset_sum = 0.0
        self.offset_records = 0
        if outside:
            self.lose("timing")
            return "lost"
        return None

    def take_step(self, frame, tracking):
        """The step due at the commit of frame. Returns it in samples once added to the delay, or None.

        A step that finds the mode outside TRACK is dropped and the loop keeps waiting."""
        if self.step is None or self.step[0] != frame:
            return None
        step = self.step[1]
        self.step, self.next_step = self.next_step, None
        if not tracking:
            return None
        self.step = None
        self.delay += step
        self.waiting = False
        return step

    def lose(self, detector):
        self.locked = False
        self.good = 0
        self.bad = 0
        self.freq_detector.clear()
        self.timing_detector.clear()
        self.lost_count += 1
        self.lost_by = detector

    def update(self, cpe_cycles, timing_disc, ppow, nvar):
        """One data record in TRACK. Returns 'lost' on loss of lock, else None."""
        e = np.round(cpe_cycles * 2.0 ** 16) / 2.0 ** 16
        t = acq.wrap_offset(np.round(timing_disc * 256.0) / 256.0 - self.offset)
        weak = ppow < self.cfg.lol_threshold * nvar
        if not self.cfg.freq_hold and not weak:
            k1, k2, k3 = self.cfg.fl_shifts[self.gear_of(self.freq_updates)]
            self.freq_rate += e * 2.0 ** -(k3 + FL_RATE_SHIFT)
            self.freq += e * 2.0 ** -(k2 + FL_INT_SHIFT) + self.freq_rate
            self.freq_out = self.freq + e * 2.0 ** -(k1 + FL_PROP_SHIFT)
            self.freq_updates += 1
        if not self.cfg.timing_hold and not weak and not self.waiting:
            k1, k2 = self.cfg.tl_shifts[self.gear_of(self.timing_updates)]
            self.delay_rate += t * 2.0 ** -(k2 + TL_INT_SHIFT)
            self.delay += t * 2.0 ** -(k1 + TL_PROP_SHIFT) + self.delay_rate
            self.timing_moves += 1
            # the timing gears wait while a pull-in is large
            if abs(t) <= self.cfg.timing_detector[0]:
                self.timing_updates += 1

        # the frame's slope for the next offset
        if not weak:
            self.offset_sum += self.offset + t
            self.offset_records += 1

        # pilot SNR on every record, the loop detectors on qualified ones
        self.good = self.good + 1 if ppow >= self.cfg.lock_threshold * nvar else 0
        self.bad = self.bad + 1 if weak else 0
        if self.good >= max(self.cfg.lock_count, 1):
            self.locked = True
        lost = []
        if self.bad >= max(self.cfg.lol_count, 1):
            lost.append("snr")
        if not weak and self.freq_detector.update(abs(e)):
            lost.append("freq")
        if not weak and not self.waiting and self.timing_detector.update(abs(t)):
            lost.append("timing")
        if lost:
            self.lose(lost[0])
            return "lost"
        return None

    def frequency(self):
        return self.freq_out

    def freq_locked(self):
        return self.freq_detector.locked and not self.cfg.freq_hold

    def timing_locked(self):
        return self.timing_detector.locked and not self.cfg.timing_hold


def closed_loop_response(loops, offsets, delay_symbols=2):
    """Drive the frequency loop with a true offset per symbol (cycles per sample) through a pure delay.

    Returns the phase error seen by the loop each symbol and the correction after each update.
    The phase is referred to the start, as between two preambles.
    """
    phase = 0.0
    corrections = [0.0] * delay_symbols
    errors, outputs = [], []
    for offset in offsets:
        applied = corrections[-delay_symbols]
        phase += (offset - applied) * wf.SYM_LEN
        errors.append(phase)
        loops.update(phase, 0.0, 1.0, 0.0)
        corrections.append(loops.frequency())
        outputs.append(loops.frequency())
    return np.array(errors), np.array(outputs)
