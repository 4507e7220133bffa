import numpy as np

from . import acq, frontend, loops, profile, rx
from . import waveform as wf

# A correction from symbol s reaches the derotator and the resampler this many
# slots after the first sample of that symbol's window: the FFT block, the
# estimator's wait for the last pilot and the loop arithmetic. It makes the
# first measured effect fall in symbol s + 2.
LOOP_LATENCY = 9000
ACQ_LATENCY = 20000  # slots from the end of the preamble to the acquisition result
ANCHOR_LEAD = 64  # TX samples from ceil(u) of a re-anchored slot to the first sample emitted after it


class Steps:
    """Piecewise-constant value of a slot or TX index, starting at zero."""

    def __init__(self):
        self.at = [-np.inf]
        self.value = [0.0]

    def set(self, at, value):
        while len(self.at) > 1 and self.at[-1] >= at:
            self.at.pop()
            self.value.pop()
        self.at.append(float(at))
        self.value.append(float(value))

    def add(self, at, delta):
        """Add delta to the value from at on, keeping the later steps."""
        index = int(np.searchsorted(np.array(self.at), float(at), side="right"))
        if self.at[index - 1] != float(at):
            self.at.insert(index, float(at))
            self.value.insert(index, self.value[index - 1])
            index += 1
        for k in range(index - 1, len(self.value)):
            self.value[k] += float(delta)

    def __call__(self, x):
        index = np.searchsorted(np.array(self.at), np.asarray(x, dtype=float), side="right") - 1
        return np.array(self.value)[index]

    def integral(self, x):
        """Integral of the value from slot 0 to each slot x (the phase of a frequency)."""
        x = np.asarray(x, dtype=float)
        at = np.concatenate([[0.0], np.maximum(self.at[1:], 0.0)])
        value = np.array(self.value)
        phase = np.concatenate([[0.0], np.cumsum(value[:-1] * np.diff(at))])
        index = np.searchsorted(at, x, side="right") - 1
        index = np.maximum(index, 0)
        return phase[index] + value[index] * (x - at[index])


class ClosedLoop:
    """Reference receiver with its own acquisition and tracking loops, symbol by symbol."""

    def __init__(self, slots, times, tx_epoch, fcw_fn, delay_fn, frame_cfgs, loop_cfg, acq_cfg,
                 bypass=True, interpolator="ideal", latency=LOOP_LATENCY, prof_threshold=0x1000, anchor=None):
        self.slots = slots
        self.times = times
        self.index = np.arange(slots.size, dtype=float)
        self.tx_epoch = tx_epoch
        self.delay_fn = delay_fn
        self.frame_cfgs = frame_cfgs
        self.loops = loops.Loops(loop_cfg)
        self.acq_cfg = acq_cfg
        self.mode = "sync" if bypass else "acquire"
        self.interpolator = interpolator
        self.latency = latency
        self.derotated = frontend.derotate(slots, fcw_fn(times))
        self.grid_times = times[::64]
        self.mapping = frontend.Mapping(tx_epoch, delay_fn, self.grid_times)
        self.freq = Steps()  # cycles per sample, by slot
        self.delay = Steps()  # samples, by TX index
        self.rate = Steps()  # timing-loop rate state, samples per update, by TX index
        self.updates = []  # TX index at which each timing-loop update applies
        self.receiver = rx.default_receiver()
        self.prof_threshold = prof_threshold
        self.clear_profiles()
        self.attempts = []
        self.trace = []
        self.frame_arrivals = []
        self.frame_results = []
        self.losses = []  # detector of each loss of lock in TRACK
        self.steps = []  # timing-loop steps of the first profile result

        # A record that starts on a re-anchor (a switch slot as its first slot, anchor = 0) emits from TX
        # sample ceil(u) + 64 of that slot, with the loop delay cleared
        self.first_sample = None
        if anchor is not None:
            t = np.array([times[anchor]], dtype=float)
            u = float(t[0] - tx_epoch - delay_fn(t)[0])
            self.first_sample = int(np.ceil(u)) + ANCHOR_LEAD

    def clear_profiles(self):
        self.groups = (profile.Group(), profile.Group())

    def invalidate(self):
        """Comb invalid: the frame's powers start again."""
        self.receiver.invalidate()
        self.clear_profiles()

    def to_slot(self, t):
        return np.interp(t, self.times, self.index, left=np.nan, right=np.nan)

    def positions(self, m):
        t = self.mapping(m, self.delay)
        return self.to_slot(t)

    def samples(self, first, last):
        """Slots first .. last - 1 derotated by the ephemeris and the loop's frequency."""
        first, last = max(first, 0), min(last, self.slots.size)
        phase = self.freq.integral(np.arange(first, last))
        return first, self.derotated[first:last] * np.exp(-2j * np.pi * np.mod(phase, 1.0))

    def window(self, m):
        pos = self.positions(m)
        if np.any(np.isnan(pos)):
            return None, None
        first = int(np.floor(np.min(pos))) - frontend.HALF_TAPS - 2
        last = int(np.ceil(np.max(pos))) + frontend.HALF_TAPS + 2
        if first < 0 or last > self.slots.size:
            return None, None
        base, x = self.samples(first, last)
        values = frontend.interpolate(x, pos - base, self.interpolator)
        return (None if np.any(np.isnan(values)) else values), pos

    def predicted_frame(self, frame):
        """Whether the prediction after the record's re-anchor can name this frame.

        The first prediction names the first frame that starts at most the widest gate before ceil(u), so
        an earlier frame gets no attempt. Without a re-anchor every frame whose window the record holds
        can be attempted.
        """
        if self.first_sample is None:
            return True
        return self.first_sample - ANCHOR_LEAD - frame * wf.FRAME_LEN <= acq.WINDOW_MAX

    def preamble_window(self, frame, backoff):
        """Samples of a frame's preamble window and how many of them precede the first emitted sample.

        Those samples are zeros, and the window serves the acquisition only.
        """
        m = frame * wf.FRAME_LEN + wf.CP_LEN - backoff + np.arange(wf.FFT_N)
        head = 0 if self.first_sample is None else int(np.clip(self.first_sample - m[0], 0, wf.FFT_N))
        if head == wf.FFT_N:
            return None, head
        values, _ = self.window(m[head:])
        if values is None:
            return None, head
        return np.concatenate([np.zeros(head, dtype=complex), values]), head

    def acquire(self, frame):
        cfg = self.frame_cfgs[frame]
        m0 = frame * wf.FRAME_LEN
        if not self.predicted_frame(frame):
            return None
        predicted = self.positions(np.array([float(m0)]))[0]
        values, head = self.preamble_window(frame, cfg["backoff"])
        if values is None:
            return None
        if np.isnan(predicted):
            # a frame that starts before the record's first slot, placed by the mapping of its window
            lead = wf.CP_LEN - cfg["backoff"] + head
            span = wf.FFT_N - head
            ends = self.positions(np.array([float(m0 + lead), float(m0 + lead + span)]))
            predicted = ends[0] - (ends[1] - ends[0]) * lead / span
            if not predicted < self.index[0]:
                return None
            predicted_t = self.times[0] - (self.index[0] - predicted) * (self.times[1] - self.times[0]) / \
                (self.index[1] - self.index[0])
        else:
            predicted_t = float(np.interp(predicted, self.index, self.times))
        reach = self.acq_cfg.window + 8
        first = int(np.floor(predicted)) - reach
        base, x = self.samples(first, first + 2 * reach + acq.SPAN)
        spectrum = np.fft.fft(values)
        result = acq.attempt(x, predicted_t, spectrum, cfg["zc_root"], cfg["backoff"], self.acq_cfg,
                             times=self.times[base:base + x.size])
        if result is None:
            return None
        result.frame = frame
        result.partial = head
        result.slot = float(predicted)
        result.slot_t = predicted_t
        result.loop_freq = float(self.freq(predicted))
        result.loop_delay = float(self.delay(m0))
        self.attempts.append(result)
        if result.ok:
            self.loops.leave_track()
            apply_slot = predicted + wf.SYM_LEN + ACQ_LATENCY
            self.loops.add_acquisition(result.cfo, result.timing, result.offset)
            self.freq.set(apply_slot, self.loops.frequency())
            self.delay.set(m0 + wf.SYM_LEN + ACQ_LATENCY, self.loops.delay)
            self.invalidate()
            self.mode = "sync"
        return result

    def commit_time(self, frame):
        """Receive T of a frame's first TX sample on the model's own mapping."""
        m0 = np.array([float(frame * wf.FRAME_LEN)])
        return float(self.mapping(m0, self.delay)[0])

    def commit_mapper(self):
        """Receive T of a TX index with the loop delay that the run left, for the selector's event times."""

        def mapper(m):
            m = np.array([float(m)])
            return float(self.mapping(m, self.delay)[0])

        return mapper

    def take_profile(self, frame, symbol, res, backoff):
        """Profile of a pilot-phase-3 symbol into its group, with its timing-loop terms."""
        group = profile.group_of(symbol)
        if group is None:
            return
        spectrum = np.zeros(wf.FFT_N, dtype=complex)
        spectrum[wf.ACTIVE_BIN] = res.h
        p = profile.powers(profile.entries(spectrum, backoff))
        m0 = float(frame * wf.FRAME_LEN)
        m = m0 + symbol * wf.SYM_LEN
        updates = sum(1 for at in self.updates if m0 < at <= m)
        u, n, c = profile.terms(float(self.delay(m)), float(self.delay(m0)), float(self.rate(m)), updates)
        self.groups[group].add(p, u, n, c)

    def close_frame(self, frame, backoff):
        """Evaluate the frame's groups, report its arrival and hand the result to the timing loop."""
        result = profile.frame_result(self.groups[0], self.groups[1], backoff, self.prof_threshold)
        result.update(frame=frame, mode=self.mode)
        if result["found"]:
            commit_t = self.commit_time(frame)
            result.update(commit_t=commit_t)
            self.frame_arrivals.append(dict(frame=frame, commit_t=commit_t, timing=result["offset"],
                                            arrival_t=commit_t + result["offset"], first_path=result["first_path"],
                                            mean_path=result["mean_path"], line=result["line"],
                                            last_tap=result["last_tap"], count=result["count"], mode=self.mode))
        self.frame_results.append(result)
        self.clear_profiles()
        if self.mode == "track":
            lost = self.loops.frame_result(result["found"], result["mean_path"], backoff, result["outside"],
                                           frame)
            if lost:
                self.losses.append(self.loops.lost_by)
                self.mode = "holdover"
                self.loops.enter_holdover()
                slot = self.to_slot(self.commit_time(frame + 1))
                if np.isfinite(slot):
                    self.freq.set(slot + self.latency, self.loops.frequency())
                self.invalidate()

    def run(self, last_symbol=wf.SYMS_PER_FRAME - 1):
        results = []
        for frame, cfg in enumerate(self.frame_cfgs):
            # the first result's step lands one TX sample after the commit, so D(0) and T_c are before it
            step = self.loops.take_step(frame, self.mode == "track")
            if step is not None:
                self.delay.add(frame * wf.FRAME_LEN + 1, step)
                self.steps.append(dict(frame=frame, step=step))
            if self.mode in ("acquire", "holdover"):
                self.acquire(frame)
                self.close_frame(frame, cfg["backoff"])
                continue
            for symbol in range(last_symbol + 1):
                m = frontend.window_indices(frame, symbol, cfg["backoff"])
                values, pos = self.window(m)
                if values is None:
                    continue
                if symbol == 0:
                    self.receiver.symbol(np.fft.fft(values), frame, 0, cfg)
                    if self.mode == "sync":
                        self.mode = "track"
                    continue
                if self.mode != "track":
                    continue
                res = self.receiver.symbol(np.fft.fft(values), frame, symbol, cfg)
                if res is None:
                    continue
                res.window_start = float(np.interp(pos[0], self.index, self.times))
                res.loop_freq = float(self.freq(pos[0]))
                res.loop_delay = float(self.delay(m[0]))
                results.append(res)
                if symbol % wf.PILOT_PHASES == 0:
                    self.take_profile(frame, symbol, res, cfg["backoff"])
                timing_before = self.loops.timing_moves
                lost = self.loops.update(res.phi / (2 * np.pi), res.disc, res.ppow, res.nvar)
                apply_slot = pos[0] + self.latency
                self.freq.set(apply_slot, self.loops.frequency())
                self.delay.set(m[0] + self.latency, self.loops.delay)
                if self.loops.timing_moves != timing_before:
                    self.rate.set(m[0] + self.latency, self.loops.delay_rate)
                    self.updates.append(float(m[0] + self.latency))
                self.trace.append((float(apply_slot), self.loops.frequency(), self.loops.delay,
                                   self.loops.locked, self.loops.gear()))
                if lost:
                    self.losses.append(self.loops.lost_by)
                    self.mode = "holdover"
                    self.loops.enter_holdover()
                    self.freq.set(apply_slot, self.loops.frequency())
                    self.invalidate()
                    break
            self.close_frame(frame, cfg["backoff"])
        return results
