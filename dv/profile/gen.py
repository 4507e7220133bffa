"""Profile scripts for tb_profile: refresh passes, commits, loop updates, resets."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import waveform as wf  # noqa: E402

ACTIVE = np.concatenate([np.arange(-1600, 0), np.arange(1, 1601)])  # k in stream order
PASS = len(ACTIVE)
PROFILE_PERIOD = 4 * wf.SYM_LEN  # one refresh every fourth symbol
PASS_DELAY = 9000  # first sample of a profile symbol to the start of its pass
AMPLITUDE = 3000.0  # comb units of a unit-gain path
Q40 = float(1 << 40)


class Script:
    def __init__(self, seed):
        self.lines = []
        self.rng = np.random.default_rng(seed)
        self.backoff = [32, 32]
        self.meta = {}

    def wait(self, cycles):
        if cycles > 0:
            self.lines.append(f"W {int(cycles)}")

    def config(self, backoff0, backoff1=None):
        self.backoff = [backoff0, backoff0 if backoff1 is None else backoff1]
        self.lines.append(f"G {self.backoff[0]} {self.backoff[1]}")

    def threshold(self, code):
        self.lines.append(f"H {int(code)}")

    def valid(self, level):
        self.lines.append(f"V {int(level)}")

    def reset(self, cycles):
        self.lines.append(f"R {int(cycles)}")

    def commit(self, frame):
        self.lines.append(f"C {frame}")

    def reanchor_commit(self, frame):
        """A re-anchor commits a newer frame while the previous close is pending."""
        self.lines.append(f"D {frame}")

    def commit_during_pass(self, bin_index, frame):
        """The next pass carries a commit of frame on its bin bin_index."""
        self.lines.append(f"K {bin_index} {frame}")

    def symbol(self, frame, symbol):
        self.lines.append(f"S {frame} {symbol}")

    def delay(self, samples):
        self.lines.append(f"L {int(round(samples * Q40))}")

    def rate(self, samples):
        self.lines.append(f"T {int(round(samples * Q40))}")

    def estimates(self, taps, backoff, snr_db=None, scale=AMPLITUDE):
        """H(k) on every active bin for paths [(delay, gain)] relative to the TX grid."""
        h = np.zeros(PASS, dtype=complex)
        for delay, gain in taps:
            h += gain * np.exp(-2j * np.pi * ACTIVE * (delay + backoff) / wf.FFT_N)
        h *= scale
        if snr_db is not None:
            sigma = scale * 10 ** (-snr_db / 20) / np.sqrt(2)
            h += sigma * (self.rng.standard_normal(PASS) + 1j * self.rng.standard_normal(PASS))
        re = np.clip(np.round(h.real), -32767, 32767).astype(int)
        im = np.clip(np.round(h.imag), -32767, 32767).astype(int)
        return re, im

    def profile(self, frame, symbol, taps, refresh=1, snr_db=None, scale=AMPLITUDE):
        gen = frame & 1
        re, im = self.estimates(taps, self.backoff[gen], snr_db, scale)
        self.lines.append(f"P {gen} {frame} {symbol} {refresh}")
        self.lines += [f"{a} {b}" for a, b in zip(re, im)]

    def frame(self, frame, profiles, first_symbol=4, loop=None, symbols=None):
        """One frame: commit, then a snapshot and a pass for each profile.

        profiles holds (taps, options) pairs, on symbols first_symbol,
        first_symbol + 4, .. unless symbols lists them. loop, when given, is
        called before each snapshot with the profile's index and returns the
        cycles it used.
        """
        if symbols is None:
            symbols = [first_symbol + 4 * index for index in range(len(profiles))]
        self.commit(frame)
        self.wait(200)
        for index, (taps, options) in enumerate(profiles):
            symbol = symbols[index]
            used = 0
            if loop is not None:
                used = loop(self, index)
            self.symbol(frame, symbol)
            self.wait(PASS_DELAY - used - 1)
            self.profile(frame, symbol, taps, **options)
            if index < len(profiles) - 1:
                self.wait((symbols[index + 1] - symbol) * wf.SYM_LEN - PASS_DELAY - PASS)

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.lines) + "\n")
        (out / "case.json").write_text(json.dumps(self.meta, indent=1))


def between_frames(script):
    """Time from the last pass start of a frame to the next commit: the last profile is still in progress."""
    script.wait(6000)


def tail(script):
    script.wait(60000)


ONE = [(3.0, 1.0)]
ECHO = [(5.0, 1.0), (200.0, 0.5)]


def case_frac(script):
    script.config(32)
    script.valid(1)
    fractions = [0.125 * step for step in range(8)]
    for index, fraction in enumerate(fractions):
        taps = [(3.0 + fraction, 1.0)]
        script.frame(index + 1, [(taps, {}), (taps, {})])
        between_frames(script)
    script.commit(len(fractions) + 1)
    tail(script)
    script.meta["truth"] = [[[3.0 + f, 1.0]] for f in fractions]


def case_dc(script):
    script.config(100)
    script.valid(1)
    script.frame(1, [(ECHO, {}), (ECHO, {}), (ECHO, {})])
    between_frames(script)
    script.commit(2)
    tail(script)
    script.meta["dc_entry"] = True


def case_edge(script):
    script.config(32)
    script.valid(1)
    outside = [(0.0, 1.0), (482.3, 0.5)]
    inside = [(0.0, 1.0), (470.6, 0.5)]
    script.frame(1, [(outside, {}), (outside, {})])
    between_frames(script)
    edge = [(0.0, 1.0), (487.6, 0.5)]
    script.frame(2, [(inside, {}), (inside, {})])
    between_frames(script)
    script.frame(3, [(edge, {}), (edge, {})])
    between_frames(script)
    script.commit(4)
    tail(script)
    script.meta["outside"] = [0, 1, 0, 1]


def case_late(script):
    script.config(32)
    script.valid(1)
    late = [(2.0, 1.0), (420.4, 0.5)]
    script.frame(1, [(late, {"snr_db": 25}), (late, {"snr_db": 25}), (late, {"snr_db": 25})])
    between_frames(script)
    script.threshold(0x0800)
    script.frame(2, [(late, {"snr_db": 25}), (late, {"snr_db": 25})])
    between_frames(script)
    script.commit(3)
    tail(script)


def case_empty(script):
    script.config(32)
    script.valid(1)
    script.frame(1, [([], {})])
    between_frames(script)
    script.frame(2, [])
    script.wait(20000)
    script.frame(3, [(ONE, {"refresh": 0})])
    between_frames(script)
    script.commit(4)
    tail(script)
    script.meta["found"] = [0, 0, 0, 0]


def case_invalid(script):
    script.config(32)
    script.valid(1)
    before = [(40.0, 1.0)]
    after = [(7.3, 1.0)]
    script.commit(1)
    script.wait(200)
    for index, taps in enumerate([before, before, after, after]):
        symbol = 4 + 4 * index
        script.symbol(1, symbol)
        script.wait(PASS_DELAY - 1)
        if index == 2:
            script.valid(0)
            script.wait(50)
            script.valid(1)
            script.wait(50)
        script.profile(1, symbol, taps)
        script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.commit(2)
    tail(script)


def case_reset(script):
    script.config(32)
    script.valid(1)
    first = [(60.0, 1.0)]
    second = [(11.6, 1.0)]
    script.commit(1)
    script.wait(200)
    script.symbol(1, 4)
    script.wait(PASS_DELAY - 1)
    script.profile(1, 4, first)
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(1, 8)
    script.wait(PASS_DELAY - 1)
    script.profile(1, 8, first)
    script.wait(5000)
    script.reset(4)
    script.profile(1, 12, second)
    script.wait(PROFILE_PERIOD - PASS - PASS_DELAY)
    script.symbol(1, 16)
    script.wait(PASS_DELAY - 1)
    script.profile(1, 16, second)
    between_frames(script)
    script.commit(2)
    tail(script)


def case_corr(script):
    script.config(32)
    script.valid(1)
    taps = [(4.4, 1.0), (30.0, 0.3)]
    scales = [1.0, 0.4, 0.8, 0.6]
    state = {"delay": 0.0, "rate": 0.0}

    def steady(s, index):
        # three updates a profile: a ramp at the rate state, a step, a rate change
        used = 0
        for update in range(3):
            if index == 1 and update == 1:
                state["delay"] += 0.75
            if index == 2 and update == 0:
                state["rate"] += 0.004
            state["delay"] += state["rate"]
            s.rate(state["rate"])
            s.delay(state["delay"])
            s.wait(400)
            used += 402
        return used

    state["rate"] = 0.0106
    script.rate(state["rate"])
    script.delay(0.0)
    for frame in (1, 2):
        profiles = [(taps, {"scale": AMPLITUDE * scale, "snr_db": 30}) for scale in scales]
        script.frame(frame, profiles, loop=steady)
        between_frames(script)
    script.commit(3)
    tail(script)


def case_random(script):
    rng = script.rng
    script.valid(1)
    state = {"delay": 0.0, "rate": float(rng.uniform(-0.02, 0.02))}

    def drift(s, index):
        used = 0
        for _ in range(2):
            state["delay"] += state["rate"]
            s.rate(state["rate"])
            s.delay(state["delay"])
            s.wait(300)
            used += 302
        return used

    script.rate(state["rate"])
    script.delay(0.0)
    for frame in range(1, 4):
        script.config(int(rng.choice([32, 64, 128])), int(rng.choice([32, 64, 128])))
        script.threshold(int(rng.choice([0x0800, 0x1000, 0x2000])))
        first = float(rng.uniform(0.0, 40.0))
        taps = [(first, 1.0)]
        for _ in range(int(rng.integers(1, 3))):
            taps.append((first + float(rng.uniform(2.0, 380.0)),
                         float(rng.uniform(0.2, 0.7)) * np.exp(2j * np.pi * rng.uniform())))
        snr = float(rng.uniform(10.0, 25.0))
        profiles = [(taps, {"snr_db": snr, "scale": AMPLITUDE * float(rng.uniform(0.5, 1.0))}) for _ in range(4)]
        script.frame(frame, profiles, loop=drift)
        between_frames(script)
    script.commit(4)
    tail(script)


def case_strong(script):
    script.config(32)
    script.valid(1)
    strong = [(6.2, 1.0), (90.0, 0.4)]
    weak = [(6.2, 1.0)]
    script.frame(1, [(strong, {"scale": 16000.0, "snr_db": 30}) for _ in range(4)])
    between_frames(script)
    script.frame(2, [(weak, {"snr_db": 3}) for _ in range(3)])
    between_frames(script)
    script.commit(3)
    tail(script)


def case_close(script):
    script.config(32)
    script.valid(1)
    old = [(21.4, 1.0)]
    new = [(8.8, 1.0)]
    script.frame(1, [(old, {}), (old, {})])
    # the next frame's first sample is committed while the third pass of frame 1 streams in
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(1, 12)
    script.wait(PASS_DELAY - 1)
    script.commit_during_pass(1500, 2)
    script.profile(1, 12, old)
    script.wait(PROFILE_PERIOD - PASS)
    script.symbol(2, 4)
    script.wait(PASS_DELAY - 1)
    script.profile(2, 4, new)
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(2, 8)
    script.wait(PASS_DELAY - 1)
    script.profile(2, 8, new)
    between_frames(script)
    script.commit(3)
    tail(script)


def case_jump(script):
    script.config(32)
    script.valid(1)
    old = [(21.4, 1.0)]
    new = [(13.7, 1.0)]
    script.frame(1, [(old, {}), (old, {})])
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(1, 12)
    script.wait(PASS_DELAY - 1)
    script.commit_during_pass(1500, 2)
    script.profile(1, 12, old)
    # frame 1 still waits for the pass above, and a re-anchor jumps to frame 3
    script.wait(20)
    script.reanchor_commit(3)
    script.wait(PROFILE_PERIOD - PASS)
    script.symbol(3, 4)
    script.wait(PASS_DELAY - 1)
    script.profile(3, 4, new)
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(3, 8)
    script.wait(PASS_DELAY - 1)
    script.profile(3, 8, new)
    between_frames(script)
    script.commit(4)
    tail(script)


def queue_case(script, gap):
    """profile_jump, then the new line's first frame commit gap cycles after the re-anchor."""
    script.config(32)
    script.valid(1)
    old = [(21.4, 1.0)]
    new = [(13.7, 1.0)]
    script.frame(1, [(old, {}), (old, {})])
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(1, 12)
    script.wait(PASS_DELAY - 1)
    script.commit_during_pass(1500, 2)
    script.profile(1, 12, old)
    # a re-anchor, then the new line's first frame commit while frame 1 still waits
    script.wait(20)
    script.reanchor_commit(3)
    script.wait(gap)
    script.commit(4)
    script.wait(PROFILE_PERIOD - PASS - gap)
    script.symbol(4, 4)
    script.wait(PASS_DELAY - 1)
    script.profile(4, 4, new)
    script.wait(PROFILE_PERIOD - PASS_DELAY - PASS)
    script.symbol(4, 8)
    script.wait(PASS_DELAY - 1)
    script.profile(4, 8, new)
    between_frames(script)
    script.commit(5)
    tail(script)


def case_queue(script):
    queue_case(script, 2000)


def case_queue_start(script):
    # the commit falls in the cycle in which the close of frame 1 starts
    queue_case(script, 11382)
    script.meta["commit_at_close"] = True


class Loop:
    """Timing loop that moves its delay by step a symbol and reports rate as its rate state.

    The updates of the symbols since the last call are applied just before
    the next profile symbol, two cycles each.
    """

    def __init__(self, step, rate):
        self.step = step
        self.rate = rate
        self.delay = 0.0
        self.symbol = 0

    def start(self, script):
        script.rate(self.rate)
        script.delay(self.delay)
        self.symbol = 0

    def to(self, script, symbol):
        count = symbol - self.symbol
        for _ in range(count):
            self.delay += self.step
            script.rate(self.rate)
            script.delay(self.delay)
        self.symbol = symbol
        return 2 * count


def drift_taps(first, drift, step, updates, echo=None):
    """Paths of a profile whose first path lies at first + drift * n in the frame's first mapping.

    The loop has moved the profile's own mapping by step * n, so the path
    is seen that much earlier.
    """
    delay = first + (drift - step) * updates
    taps = [(delay, 1.0)]
    if echo is not None:
        taps.append((delay + echo[0], echo[1]))
    return taps


LINE_FIRST = 6.3  # samples after the TX grid at the frame's first sample
LINE_DRIFT = 0.004  # samples an update left by the ephemeris


def case_line(script):
    """Both groups found, a loop whose rate state has not settled, and a path drifting on a line.

    The third frame turns the loop, its rate state and the drift negative,
    so the line falls from the early group to the late one, and only the
    late group sees an echo.
    """
    script.config(32)
    script.valid(1)
    loop = Loop(step=0.006, rate=0.0025)
    loop.start(script)
    few = [4, 8, 12, 16, 68, 72, 76, 80]
    # symbols, loop step, rate state, drift, echo, echo in the late group only, SNR
    frames = [
        (list(range(4, 125, 4)), 0.006, 0.0025, LINE_DRIFT, None, False, None),
        (few, 0.006, 0.0025, LINE_DRIFT, (40.0, 0.5), False, 20),
        (few, -0.006, -0.0025, -LINE_DRIFT, (60.0, 0.5), True, None),
    ]
    truth = []
    for number, (symbols, step, rate, drift, echo, late_only, snr) in enumerate(frames, start=1):
        loop.step = step
        loop.rate = rate
        options = {} if snr is None else {"snr_db": snr}
        profiles = [(drift_taps(LINE_FIRST, drift, step, symbol,
                                echo if symbol >= 68 or not late_only else None), options)
                    for symbol in symbols]
        script.frame(number, profiles, loop=lambda s, index, sy=symbols: loop.to(s, sy[index]), symbols=symbols)
        loop.symbol = 0
        between_frames(script)
        truth.append(LINE_FIRST if snr is None else None)
    script.commit(len(frames) + 1)
    tail(script)
    script.meta["line_truth"] = truth
    script.meta["line"] = [1, 1, 1]


def case_fallback(script):
    """One group found: early only, late only, and a late group without a kept tap."""
    script.config(32)
    script.valid(1)
    loop = Loop(step=0.006, rate=0.006)
    loop.start(script)
    taps = [(5.7, 1.0), (120.0, 0.4)]
    plan = [
        ([4, 8, 12, 16], [taps] * 4),
        ([68, 72, 76, 80], [taps] * 4),
        ([8, 12, 72, 76], [taps, taps, [], []]),
    ]
    for number, (symbols, paths) in enumerate(plan, start=1):
        if number == 3:
            loop.rate = 0.002
        # a profile without paths has no noise either, so its group keeps no tap
        profiles = [(path, {"snr_db": 25} if path else {}) for path in paths]
        script.frame(number, profiles, loop=lambda s, index, sy=symbols: loop.to(s, sy[index]), symbols=symbols)
        loop.symbol = 0
        between_frames(script)
    script.commit(len(plan) + 1)
    tail(script)
    script.meta["found"] = [0, 1, 1, 1]
    script.meta["line"] = [0, 0, 0]


def case_span(script):
    """The line needs 16 updates between the groups' mean positions: about 15.5 and 16.5 of them.

    A spread of exactly 16 is left out, because the model's mean positions
    land on either side of it by rounding.
    """
    script.config(32)
    script.valid(1)
    symbols = [60, 64, 68, 72]
    loop = Loop(step=0.01, rate=0.003)
    loop.start(script)
    for number, spread in enumerate([(15, 16), (16, 17), (14, 22)], start=1):
        updates = [10, 10, 10 + spread[0], 10 + spread[1]]
        taps = [drift_taps(9.1, 0.002, loop.step, n) for n in updates]

        def apply(s, index, updates=updates):
            count = updates[index] - (updates[index - 1] if index else 0)
            used = 0
            for _ in range(count):
                loop.delay += loop.step
                s.rate(loop.rate)
                s.delay(loop.delay)
                used += 2
            return used

        script.frame(number, [(t, {}) for t in taps], loop=apply, symbols=symbols)
        between_frames(script)
    script.commit(4)
    tail(script)
    script.meta["line"] = [0, 1, 1]


def case_split(script):
    """Comb invalidation between the groups, and inside the late group."""
    script.config(32)
    script.valid(1)
    early = [(33.0, 1.0)]
    late = [(4.9, 1.0)]
    for number, cut in enumerate([68, 72], start=1):
        script.commit(number)
        script.wait(200)
        symbols = [56, 60, 64, 68, 72, 76]
        previous = 0
        for symbol in symbols:
            script.wait((symbol - previous) * wf.SYM_LEN - (PASS_DELAY + PASS if previous else 200))
            previous = symbol
            script.symbol(number, symbol)
            script.wait(PASS_DELAY - 1)
            if symbol == cut:
                script.valid(0)
                script.wait(50)
                script.valid(1)
                script.wait(50)
            script.profile(number, symbol, early if symbol < cut else late)
        between_frames(script)
    script.commit(3)
    tail(script)
    script.meta["found"] = [0, 1, 1]


CASES = {
    "line": case_line,
    "fallback": case_fallback,
    "span": case_span,
    "split": case_split,
    "close": case_close,
    "jump": case_jump,
    "queue": case_queue,
    "queue_start": case_queue_start,
    "strong": case_strong,
    "random": case_random,
    "frac": case_frac,
    "dc": case_dc,
    "edge": case_edge,
    "late": case_late,
    "empty": case_empty,
    "invalid": case_invalid,
    "reset": case_reset,
    "corr": case_corr,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    script = Script(args.seed)
    script.meta["case"] = args.case
    CASES[args.case](script)
    script.write(pathlib.Path(args.out))


if __name__ == "__main__":
    main()
