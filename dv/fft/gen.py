"""Write the FFT testbench stimulus and the expected blocks of one test case."""
import argparse
import json
import pathlib

import numpy as np

N = 4096
CP = 512
SYM = 4608
IDLE_FLUSH = 4608  # idle cycles after a forward block's run before a flush
FLUSH_LEAD = 2  # cycles the sweep starts ahead of the nominal flush start
FLUSH_SWEEP = 10
FLUSH_DRAIN = 9000
# A head start D cycles after the last sample of a block finds the reader of
# that block at sample D - 7 or so, depending on the read-slot phase: a head
# k <= D - 8 is always taken, and k >= D - 4 never
HEAD_GAPS = (600, 601)
HEAD_TAKEN = 8
HEAD_REFUSED = 4


def exponent_rule(block):
    """Smallest e in 0..12 with sum(max + ceil(min / 2)) of |I|, |Q| below 2^(15 + e)."""
    a = np.abs(block.real).astype(np.int64)
    b = np.abs(block.imag).astype(np.int64)
    bound = int(np.sum(np.maximum(a, b) + ((np.minimum(a, b) + 1) >> 1)))
    e = 0
    while e < 12 and bound >= 1 << (15 + e):
        e += 1
    return e


class Stimulus:
    def __init__(self, rng, backoff=(128, 128)):
        self.rng = rng
        self.backoff = backoff
        self.rows = []
        self.blocks = []
        self.discards = 0
        self.optional_discards = 0
        self.anchors = 0
        self.pending_disc = False
        self.last_tag = (0, 0, 0)

    def idle(self, cycles, reset=0):
        self.rows += [[reset] + [0] * 13 for _ in range(cycles)]

    def _expect(self, data, inverse, tag, optional=False, sqnr=True, partial=False):
        # Only the next forward block after a re-anchor carries disc
        disc = self.pending_disc and not inverse
        self.blocks.append({"inverse": inverse, "tag": list(tag), "disc": disc,
                            "partial": partial, "optional": optional,
                            "exponent": exponent_rule(data), "sqnr": sqnr,
                            "re": data.real.astype(int).tolist(),
                            "im": data.imag.astype(int).tolist()})
        if not inverse:
            self.pending_disc = False

    def lose(self):
        self.discards += 1

    def reanchor(self):
        """First sample after a re-anchor: one pulse unless a marked block is still pending."""
        if not self.pending_disc:
            self.anchors += 1
        self.pending_disc = True

    def symbol(self, body, frame=0, symbol=0, bubbles=0.0, cut=None, optional=False, sqnr=True,
               disc_at_start=False):
        """TX symbol with its cyclic prefix; cut = (kind, window index) breaks the window.

        With disc_at_start the first window sample carries disc and starts the window.
        """
        gen = frame & 1
        start = CP - self.backoff[gen]
        tx = [body[(i - CP) % N] for i in range(SYM)]
        i = 0
        broken = False
        while i < SYM:
            if bubbles and self.rng.random() < bubbles:
                self.rows.append([0] + [0] * 13)
                continue
            w = i - start
            disc = 0
            sample = i
            tag = (gen, frame, symbol)
            if disc_at_start and w == 0:
                disc = 1
                self.reanchor()
            if cut is not None and w == cut[1] and not broken:
                broken = True
                self.lose()
                kind = cut[0]
                if kind == "disc":
                    disc = 1
                    self.reanchor()
                elif kind == "skip":
                    i += 1
                    continue
                elif kind == "repeat":
                    sample = i - 1
                elif kind == "tag":
                    # the rest arrives as the next symbol's samples, a second lost window
                    self.lose()
                    symbol = (symbol + 1) % 128
                    tag = (gen, frame, symbol)
                elif kind == "stop":
                    return
            v = tx[i]
            self.rows.append([0, 1, disc, int(v.real), int(v.imag), tag[0], tag[1], tag[2],
                              sample, 0, 0, 0, 0, 0])
            i += 1
        if not broken:
            window = np.roll(body, self.backoff[gen])
            self.last_tag = (gen, frame, symbol)
            self._expect(window, False, (gen, frame, symbol), optional, sqnr)

    def restart(self, body, frame, symbol, head, accepted=True, stop=None, skip=None,
                bubbles=0.0):
        """Stream of a new line after a re-anchor, from window index head to symbol end.

        The first sample carries disc. A restart in a preamble window that the
        FFT can take gives a block whose samples below head count as zeros;
        otherwise the window is lost. stop = window index where the stream
        breaks off again, skip = window index of a sample left out.
        """
        gen = frame & 1
        start = CP - self.backoff[gen]
        tag = (gen, frame, symbol)
        tx = [body[(i - CP) % N] for i in range(SYM)]
        self.reanchor()
        taken = accepted and symbol == 0
        if not taken:
            self.lose()
        i = start + head
        while i < SYM:
            if bubbles and self.rng.random() < bubbles:
                self.rows.append([0] + [0] * 13)
                continue
            if stop is not None and i - start == stop:
                if taken:
                    self.lose()
                return
            if skip is not None and i - start == skip:
                if taken:
                    self.lose()
                taken = False
                i += 1
                continue
            v = tx[i]
            self.rows.append([0, 1, int(i == start + head), int(v.real), int(v.imag),
                              gen, frame, symbol, i, 0, 0, 0, 0, 0])
            i += 1
        if taken:
            window = np.roll(body, self.backoff[gen])
            window[:head] = 0
            self.last_tag = tag
            self._expect(window, False, tag, partial=True)

    def overlay(self, first, rows):
        """Put the inverse-block columns of rows on the stimulus from row first on."""
        self.idle(max(0, first + len(rows) - len(self.rows)))
        for n, row in enumerate(rows):
            self.rows[first + n][9:] = row[9:]

    def inverse(self, body, bubbles=0.0, optional=False):
        i = 0
        while i < N:
            if bubbles and self.rng.random() < bubbles:
                self.rows.append([0] + [0] * 13)
                continue
            v = body[i]
            self.rows.append([0, 0, 0, 0, 0, 0, 0, 0, 0, 1, int(i == 0), int(i == N - 1),
                              int(v.real), int(v.imag)])
            i += 1
        self._expect(body, True, self.last_tag, optional)

    def write(self, out, drain):
        out.mkdir(parents=True, exist_ok=True)
        with open(out / "stim.txt", "w", encoding="ascii") as handle:
            handle.write(f"{self.backoff[0]} {self.backoff[1]} {drain}\n")
            for row in self.rows:
                handle.write(" ".join(str(v) for v in row) + "\n")
        with open(out / "expected.json", "w", encoding="ascii") as handle:
            json.dump({"blocks": self.blocks, "discards": self.discards,
                       "optional_discards": self.optional_discards, "anchors": self.anchors}, handle)


def ofdm(rng, dbfs=-12.0):
    spectrum = np.zeros(N, complex)
    active = np.r_[1:1601, N - 1600:N]
    levels = np.array([-3, -1, 1, 3])
    spectrum[active] = rng.choice(levels, active.size) + 1j * rng.choice(levels, active.size)
    x = np.fft.ifft(spectrum)
    x *= 32768 * 10 ** (dbfs / 20) / np.sqrt(np.mean(np.abs(x) ** 2))
    return np.round(x)


def uniform(rng):
    return rng.integers(-32768, 32768, N) + 1j * rng.integers(-32768, 32768, N)


def tone(rng, amplitude):
    k = rng.integers(0, N)
    phase = rng.uniform(0, 2 * np.pi)
    x = np.round(amplitude * np.exp(1j * (2 * np.pi * k * np.arange(N) / N + phase)))
    return np.clip(x.real, -32768, 32767) + 1j * np.clip(x.imag, -32768, 32767)


def impulse(rng, value):
    x = np.zeros(N, complex)
    x[rng.integers(0, N)] = value
    return x


def window(stim, body, frame, symbol):
    """The window samples of a symbol alone, without the samples around it."""
    start = len(stim.rows)
    stim.symbol(body, frame=frame, symbol=symbol)
    first = start + CP - stim.backoff[frame & 1]
    stim.rows = stim.rows[:start] + stim.rows[first:first + N]


def build(case, rng):
    stim = Stimulus(rng)
    if case == "random":
        for s in range(6):
            stim.symbol(uniform(rng), frame=4, symbol=s + 1, bubbles=0.002)
    elif case == "ofdm":
        for s in range(6):
            stim.symbol(ofdm(rng), frame=5, symbol=s + 1, bubbles=0.01)
    elif case == "tones":
        # tones down to 2 LSB, then impulses and a zero block; the weak ones are
        # held to an error bound in LSBs rather than to the SQNR
        bodies = [(tone(rng, 32767 * 2.0 ** -k), k <= 6) for k in range(15)]
        bodies += [(tone(rng, 32767), True), (impulse(rng, 32767 + 32767j), True),
                   (impulse(rng, -32768 - 32768j), True), (impulse(rng, 1), False),
                   (np.zeros(N, complex), False)]
        for s, (body, sqnr) in enumerate(bodies):
            stim.symbol(body, frame=7, symbol=s, sqnr=sqnr)
    elif case == "inverse":
        stim.symbol(ofdm(rng), frame=2, symbol=1)
        stim.inverse(ofdm(rng))
        stim.inverse(uniform(rng), bubbles=0.01)
        stim.inverse(tone(rng, 20000))
        stim.idle(9000)
        stim.symbol(ofdm(rng), frame=2, symbol=5)
        stim.symbol(ofdm(rng), frame=2, symbol=6)
        stim.inverse(ofdm(rng))
        stim.idle(9000)
        stim.symbol(uniform(rng), frame=3, symbol=0)
        # inverse block starting inside a window: the window is dropped
        stim.symbol(ofdm(rng), frame=3, symbol=1, cut=("stop", 1000))
        stim.inverse(ofdm(rng))
        stim.idle(9000)
        stim.symbol(ofdm(rng), frame=3, symbol=3)
        # windows right behind an inverse block push it out, nothing is dropped
        stim.inverse(ofdm(rng))
        stim.symbol(ofdm(rng), frame=3, symbol=5)
        stim.symbol(ofdm(rng), frame=3, symbol=6, bubbles=0.01)
    elif case == "abort":
        stim.symbol(ofdm(rng), frame=9, symbol=1, bubbles=0.01)
        stim.symbol(ofdm(rng), frame=9, symbol=2, cut=("disc", 1500))
        stim.symbol(ofdm(rng), frame=9, symbol=3, bubbles=0.01)
        stim.symbol(ofdm(rng), frame=9, symbol=4, cut=("skip", 4095))
        stim.symbol(ofdm(rng), frame=9, symbol=5, cut=("repeat", 17))
        stim.symbol(ofdm(rng), frame=9, symbol=6)
        stim.symbol(ofdm(rng), frame=9, symbol=7, cut=("tag", 3000))
        stim.symbol(ofdm(rng), frame=9, symbol=9, cut=("stop", 2222))
        stim.symbol(ofdm(rng), frame=10, symbol=0, bubbles=0.02)
        stim.symbol(ofdm(rng), frame=10, symbol=1)
    elif case == "anchor":
        # Dropped windows mark nothing. A re-anchor marks the next forward block
        # and pulses once, however many disc samples come before that block.
        stim.symbol(ofdm(rng), frame=14, symbol=1)
        stim.symbol(ofdm(rng), frame=14, symbol=2, cut=("skip", 2000))
        stim.symbol(ofdm(rng), frame=14, symbol=3, bubbles=0.01)
        stim.symbol(ofdm(rng), frame=14, symbol=4, cut=("repeat", 100))
        stim.symbol(ofdm(rng), frame=14, symbol=5)
        stim.symbol(ofdm(rng), frame=14, symbol=6, cut=("disc", 1000))
        stim.symbol(ofdm(rng), frame=14, symbol=7, cut=("disc", 3000))
        stim.inverse(ofdm(rng))
        stim.symbol(ofdm(rng), frame=14, symbol=8)
        stim.symbol(ofdm(rng), frame=14, symbol=9, cut=("skip", 4000))
        stim.symbol(ofdm(rng), frame=14, symbol=10)
        stim.symbol(ofdm(rng), frame=15, symbol=0, disc_at_start=True)
        stim.symbol(ofdm(rng), frame=15, symbol=1)
    elif case == "head":
        # The first forward block after a re-anchor may start inside a preamble
        # window, its head zero and every bin marked partial
        stim.symbol(ofdm(rng), frame=20, symbol=1)
        stim.symbol(ofdm(rng), frame=20, symbol=2, cut=("stop", 2500))
        stim.idle(100)
        stim.restart(ofdm(rng), frame=30, symbol=0, head=1, bubbles=0.01)
        stim.symbol(ofdm(rng), frame=30, symbol=1)
        stim.inverse(ofdm(rng))
        stim.idle(9000)
        stim.symbol(ofdm(rng), frame=30, symbol=2, cut=("stop", 1000))
        stim.restart(ofdm(rng), frame=31, symbol=0, head=300)
        stim.symbol(ofdm(rng), frame=31, symbol=1, bubbles=0.01)
        # a re-anchor into a data symbol loses that window, as before
        stim.symbol(ofdm(rng), frame=31, symbol=2, cut=("stop", 3000))
        stim.restart(ofdm(rng), frame=40, symbol=3, head=700)
        stim.symbol(ofdm(rng), frame=40, symbol=4)
        # a second disc sample before the block: one pulse, the block still marked
        stim.symbol(ofdm(rng), frame=40, symbol=5)
        stim.restart(ofdm(rng), frame=41, symbol=6, head=2000)
        stim.idle(50)
        stim.restart(ofdm(rng), frame=50, symbol=0, head=1000)
        stim.symbol(ofdm(rng), frame=50, symbol=1)
        # odd head, the window of the old line broken off by the disc sample
        stim.symbol(ofdm(rng), frame=50, symbol=2, cut=("stop", 3500))
        stim.restart(ofdm(rng), frame=51, symbol=0, head=1001, bubbles=0.01)
        stim.inverse(ofdm(rng))
        stim.symbol(ofdm(rng), frame=51, symbol=1)
        stim.inverse(uniform(rng))
        stim.idle(9000)
        # a re-anchor inside a head block starts it again further on
        stim.restart(ofdm(rng), frame=60, symbol=0, head=777, stop=2100)
        stim.restart(ofdm(rng), frame=60, symbol=0, head=2100)
        stim.symbol(ofdm(rng), frame=60, symbol=1)
        # a skipped sample loses the head block, and the rest of the window
        # stays lost, so the next block carries disc
        stim.symbol(ofdm(rng), frame=62, symbol=5, cut=("stop", 2000))
        stim.restart(ofdm(rng), frame=63, symbol=0, head=600, skip=1800)
        stim.symbol(ofdm(rng), frame=63, symbol=1)
        # full-range block whose exponent counts the written part only
        stim.symbol(ofdm(rng), frame=64, symbol=2, cut=("stop", 4000))
        stim.restart(uniform(rng), frame=65, symbol=0, head=3000)
        stim.symbol(ofdm(rng), frame=65, symbol=1)
        # a one-sample block, then a preamble window first seen at w = 1
        # without a re-anchor, lost as before (the idle time lets the flush
        # after the last block end, which would leave no room for the head)
        stim.idle(14000)
        stim.restart(ofdm(rng), frame=70, symbol=0, head=4095)
        stim.symbol(ofdm(rng), frame=70, symbol=1)
        stim.symbol(ofdm(rng), frame=71, symbol=0, cut=("skip", 0))
        stim.symbol(ofdm(rng), frame=71, symbol=1)
    elif case == "head_room":
        # A head start needs the ring to have read the block before past the
        # head index, and during a flush the same, so that the block completes
        # after the flush. The first restarts sit far from that limit, the
        # last ones just either side of it.
        stim.symbol(ofdm(rng), frame=20, symbol=1)
        stim.restart(ofdm(rng), frame=30, symbol=0, head=2000, accepted=False)
        stim.symbol(ofdm(rng), frame=30, symbol=1)
        stim.symbol(ofdm(rng), frame=30, symbol=2, cut=("stop", 500))
        stim.idle(2000)
        stim.restart(ofdm(rng), frame=31, symbol=0, head=2000)
        stim.symbol(ofdm(rng), frame=31, symbol=1)
        # during the flush that follows an inverse block
        stim.inverse(ofdm(rng))
        stim.idle(N + 300)
        stim.restart(ofdm(rng), frame=40, symbol=0, head=3000, accepted=False)
        stim.symbol(ofdm(rng), frame=40, symbol=1)
        stim.inverse(ofdm(rng))
        stim.idle(N + 1500)
        stim.restart(ofdm(rng), frame=41, symbol=0, head=500)
        stim.symbol(ofdm(rng), frame=41, symbol=1)
        # an inverse block in progress takes the ring, and the rest of the
        # window stays lost after it
        stim.idle(9000)
        first = len(stim.rows)
        stim.inverse(ofdm(rng))
        rows = stim.rows[first:]
        stim.rows = stim.rows[:first]
        stim.idle(1000)
        stim.restart(ofdm(rng), frame=50, symbol=0, head=400, accepted=False)
        stim.overlay(first, rows)
        stim.symbol(ofdm(rng), frame=50, symbol=1)
        # heads just inside and just outside the room behind a block being
        # read, on both read-slot phases
        frame = 60
        for lead in (0, 1):
            for gap in HEAD_GAPS:
                for taken in (True, False):
                    stim.idle(lead)
                    window(stim, ofdm(rng), frame=frame, symbol=1)
                    stim.idle(gap - 1)
                    head = gap - (HEAD_TAKEN if taken else HEAD_REFUSED)
                    stim.restart(ofdm(rng), frame=frame + 1, symbol=0, head=head, accepted=taken)
                    stim.symbol(ofdm(rng), frame=frame + 1, symbol=1)
                    frame += 2
    elif case == "exponent_edge":
        # magnitude bound exactly at 2^18, then one below it: the exponent turns on
        # the rounding of min(|I|, |Q|) / 2; at -54 dBFS they are held to the LSB bound
        for s, trim in enumerate((0, 1)):
            big = np.full(N, 62)
            big[0] -= trim
            small = np.full(N, 3)
            swap = rng.random(N) < 0.5
            re = np.where(swap, small, big) * rng.choice([-1, 1], N)
            im = np.where(swap, big, small) * rng.choice([-1, 1], N)
            stim.symbol(re + 1j * im, frame=13, symbol=s + 1, sqnr=False)
    elif case == "flush_edge":
        # A block that starts as a flush begins completes after the flush, so
        # nothing waits and the inverse block right behind it is taken. The
        # start sweeps the flush decision a few cycles either way, after an
        # inverse block (its run ends one block after it) and after a forward
        # block (4,608 idle cycles after its run).
        stim.symbol(ofdm(rng), frame=6, symbol=0)
        for offset in range(FLUSH_SWEEP):
            stim.inverse(ofdm(rng))
            stim.idle(N - FLUSH_LEAD + offset)
            stim.inverse(ofdm(rng))
            stim.inverse(ofdm(rng))
            stim.idle(FLUSH_DRAIN)
        for offset in range(FLUSH_SWEEP):
            stim.symbol(ofdm(rng), frame=6, symbol=2 * offset + 1)
            stim.idle(CP - stim.backoff[0] + 2 * N + IDLE_FLUSH - SYM - FLUSH_LEAD + offset)
            window(stim, ofdm(rng), frame=6, symbol=2 * offset + 2)
            stim.inverse(ofdm(rng))
            stim.inverse(ofdm(rng))
            stim.idle(FLUSH_DRAIN)
    elif case == "reset":
        stim.symbol(ofdm(rng), frame=11, symbol=1, optional=True)
        stim.symbol(ofdm(rng), frame=11, symbol=2, optional=True)
        part = len(stim.rows)
        stim.symbol(ofdm(rng), frame=11, symbol=3)
        stim.blocks.pop()
        stim.rows = stim.rows[:part + 3000]
        stim.idle(20, reset=1)
        stim.pending_disc = False
        # the first cycle after the reset carries window sample 0
        body = ofdm(rng)
        start = CP - stim.backoff[0]
        first = len(stim.rows)
        stim.symbol(body, frame=12, symbol=1)
        stim.rows = stim.rows[:first] + stim.rows[first + start:]
        stim.symbol(ofdm(rng), frame=12, symbol=2)
    else:
        raise SystemExit(f"unknown case {case}")
    return stim


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    build(args.case, rng).write(pathlib.Path(args.out), drain=14000)


if __name__ == "__main__":
    main()
