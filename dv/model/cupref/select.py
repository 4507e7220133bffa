import math

from . import waveform as wf

DISABLED, ACQUIRE, SYNC, TRACK, HOLDOVER = range(5)
EV_FRAME_CUT = 0x12
EV_FRAME_REFUSED = 0x13
EV_HANDOVER_NOT_READY = 0x14
PASS_CYCLES = 3200  # one bin per cycle through the selector

# Outcomes of a frame
PASSED = "passed"
PASSED_CUT = "passed_cut"
REFUSED_COUNTED = "refused_counted"
REFUSED = "refused"
CUT_UNDECIDED = "cut_undecided"
UNDECIDED = "undecided"


class Symbol:
    def __init__(self, number, reach, leave=None, demapped=True):
        self.number = number
        self.reach = float(reach)
        self.leave = float(reach + PASS_CYCLES - 1 if leave is None else leave)
        self.demapped = demapped


class Frame:
    """A frame of one chain as the selector sees it.

    commit is the cycle of its commit pulse and c its commit time C (T in
    samples). A re-anchor commit opens a frame too, and cuts the one before.
    """

    def __init__(self, chain, number, commit, c, symbols, reanchor=False):
        self.chain = chain
        self.number = number
        self.commit = float(commit)
        self.c = float(c)
        self.symbols = sorted(symbols, key=lambda s: s.reach)
        self.reanchor = reanchor

    @property
    def key(self):
        return (self.chain, self.number, self.commit)


def frame_symbols(first_reach, numbers=range(1, wf.SYMS_PER_FRAME), period=wf.SYM_LEN):
    """Data symbols reaching the selector one symbol period apart from symbol 1 at first_reach."""
    return [Symbol(n, first_reach + (n - 1) * period) for n in numbers]


class Chain:
    """One chain's timeline: frames, modes and cuts (switch, datapath reset, disable)."""

    def __init__(self, frames=(), modes=((-math.inf, TRACK),), cuts=()):
        self.frames = sorted(frames, key=lambda f: f.commit)
        self.modes = sorted(modes)
        self.cuts = sorted(cuts)

    def mode(self, t):
        current = DISABLED
        for at, mode in self.modes:
            if at <= t:
                current = mode
        return current

    def mode_changes(self):
        out = []
        previous = None
        for at, mode in self.modes:
            if previous is not None and mode != previous:
                out.append((at, previous, mode))
            previous = mode
        return out

    def cut_times(self):
        """Cycles that cut the chain's frame in flight, with the reason."""
        times = [(t, reason) for t, reason in self.cuts]
        times += [(at, "leave_track") for at, old, new in self.mode_changes() if old == TRACK]
        times += [(f.commit, "reanchor") for f in self.frames if f.reanchor]
        return sorted(times)


class Handover:
    def __init__(self, at, chain, t_h):
        self.at = float(at)
        self.chain = chain
        self.t_h = float(t_h)


class Selector:
    """Output selection of the interface specification over known event times.

    reach_all: a data symbol reaches the selector in every mode (True) or
    only while its chain is in TRACK (False). margin: a decision that comes
    out otherwise when moved by this many cycles is marked open.
    """

    def __init__(self, chains, handovers=(), reach_all=True, margin=0.0):
        self.chains = chains
        self.handovers = sorted(handovers, key=lambda h: h.at)
        self.reach_all = reach_all
        self.margin = float(margin)
        self.frames = []
        for c, chain in enumerate(chains):
            for f in chain.frames:
                symbols = f.symbols if reach_all else [s for s in f.symbols if chain.mode(s.reach) == TRACK]
                self.frames.append(dict(frame=f, chain=c, symbols=symbols))
        for item in self.frames:
            self._flight(item)

    # IN FLIGHT
    def _flight(self, item):
        frame, chain = item["frame"], self.chains[item["chain"]]
        end, reason = math.inf, "open"
        if item["symbols"] and item["symbols"][-1].number == wf.SYMS_PER_FRAME - 1:
            end, reason = item["symbols"][-1].leave, "end"
        for other in self.frames:
            if other["chain"] == item["chain"] and other["frame"].commit > frame.commit and other["symbols"]:
                if other["symbols"][0].reach < end:
                    end, reason = other["symbols"][0].reach, "next"
        for at, why in chain.cut_times():
            if frame.commit < at < end:
                end, reason = at, why
                break
        item["end"], item["end_reason"] = end, reason
        item["decision"] = item["symbols"][0].reach if item["symbols"] else None

    def in_flight(self, item, t):
        return item["frame"].commit <= t < item["end"]

    # SERVING CHAIN
    def applied(self, t):
        return [h for h in self.handovers if h.at <= t]

    def serving(self, t):
        applied = self.applied(t)
        return applied[-1].chain if applied else 0

    def belongs(self, item, t):
        applied = self.applied(t)
        if not applied:
            return item["chain"] == 0
        last = applied[-1]
        before = applied[-2].chain if len(applied) > 1 else 0
        if item["frame"].c - last.t_h >= 0:
            return item["chain"] == last.chain
        return item["chain"] == before

    # DECISION
    def decide(self, item, t, refused_at):
        """(passed, counted) of the frame's decision taken at cycle t."""
        in_track = self.chains[item["chain"]].mode(t) == TRACK
        belongs = self.belongs(item, t)
        blocked = False
        for other in self.frames:
            if other["chain"] == item["chain"] or not self.in_flight(other, t):
                continue
            if other["frame"].c >= item["frame"].c or not self.belongs(other, t):
                continue
            refused = refused_at.get(id(other))
            if refused is not None and refused < t:
                continue
            blocked = True
        passed = in_track and belongs and not blocked
        return passed, in_track and belongs and blocked

    def run(self, force=None):
        """Outcome of every frame. force maps a frame key to True (passed) or False (refused)."""
        force = force or {}
        refused_at = {}
        decided = sorted((item for item in self.frames if item["decision"] is not None),
                         key=lambda item: item["decision"])
        for item in self.frames:
            item.update(outcome=UNDECIDED, open=False, passed=False)
        for item in decided:
            t = item["decision"]
            if item["end_reason"] not in ("end", "next", "open") and item["end"] <= t:
                item["outcome"] = CUT_UNDECIDED
                item["open"] = abs(item["end"] - t) <= self.margin
                continue
            passed, counted = self.decide(item, t, refused_at)
            if self.margin:
                for shifted in (t - self.margin, t + self.margin):
                    if self.decide(item, shifted, refused_at) != (passed, counted):
                        item["open"] = True
            key = item["frame"].key
            if key in force and force[key] != passed:
                passed, counted = force[key], False
                if not passed:
                    in_track = self.chains[item["chain"]].mode(t) == TRACK
                    counted = in_track and self.belongs(item, t)
            item["passed"] = passed
            if passed:
                item["outcome"] = PASSED_CUT if item["end_reason"] not in ("end", "next", "open") else PASSED
            else:
                item["outcome"] = REFUSED_COUNTED if counted else REFUSED
                refused_at[id(item)] = t
        return self.result()

    # RESULTS
    def result(self):
        count = {c: dict(cut=0, refused=0, passed=0) for c in range(len(self.chains))}
        events = []
        stream = []
        frames = []
        for item in sorted(self.frames, key=lambda item: (item["frame"].commit, item["chain"])):
            frame, c = item["frame"], item["chain"]
            outcome = item["outcome"]
            if outcome in (PASSED, PASSED_CUT):
                count[c]["passed"] += 1
                cut = item["end_reason"] not in ("end", "next", "open")
                for s in item["symbols"]:
                    if s.reach < item["decision"] or not s.demapped or s.reach >= item["end"]:
                        continue
                    # a cut inside a symbol stops it at the selector
                    unsure = cut and abs(s.leave - item["end"]) <= self.margin
                    if cut and s.leave >= item["end"] and not unsure:
                        continue
                    stream.append(dict(chain=c, frame=frame.number, symbol=s.number, reach=s.reach, leave=s.leave,
                                       open=unsure or item["open"]))
            if outcome == PASSED_CUT:
                count[c]["cut"] += 1
                events.append(dict(at=item["end"], code=EV_FRAME_CUT, chain=c, data=frame.number & 0xFFFF,
                                   open=item["open"]))
            if outcome == REFUSED_COUNTED:
                count[c]["refused"] += 1
                events.append(dict(at=item["decision"], code=EV_FRAME_REFUSED, chain=c, data=frame.number & 0xFFFF,
                                   open=item["open"]))
            frames.append(dict(chain=c, frame=frame.number, commit=frame.commit, c=frame.c, outcome=outcome,
                               open=item["open"], decision=item["decision"], end=item["end"],
                               end_reason=item["end_reason"]))
        for n, h in enumerate(self.handovers):
            mode = self.chains[h.chain].mode(h.at)
            if mode != TRACK:
                serving_before = self.handovers[n - 1].chain if n else 0
                events.append(dict(at=h.at, code=EV_HANDOVER_NOT_READY, chain=h.chain, data=mode,
                                   open=h.chain == serving_before or self._mode_near(h.chain, h.at)))
            elif self._mode_near(h.chain, h.at):
                events.append(dict(at=h.at, code=EV_HANDOVER_NOT_READY, chain=h.chain, data=None, open=True,
                                   optional=True))
        stream.sort(key=lambda s: s["reach"])
        events.sort(key=lambda e: (e["at"], e["code"], e["chain"]))
        return dict(frames=frames, count=count, events=events, stream=stream,
                    handovers=[dict(at=h.at, chain=h.chain, t_h=h.t_h) for h in self.handovers],
                    serving=self.handovers[-1].chain if self.handovers else 0)

    def _mode_near(self, chain, t):
        return any(abs(at - t) <= self.margin for at, _ in self.chains[chain].modes if math.isfinite(at))


def predict(chains, handovers=(), margin=0.0, force=None):
    """Both readings of which symbols reach the selector; frames on which they differ are open."""
    results = [Selector(chains, handovers, reach_all, margin).run(force) for reach_all in (True, False)]
    first, second = results
    other = {(f["chain"], f["frame"], f["commit"]): f for f in second["frames"]}
    for f in first["frames"]:
        g = other.get((f["chain"], f["frame"], f["commit"]))
        if g is None or g["outcome"] != f["outcome"]:
            f["open"] = True
            f["alternative"] = None if g is None else g["outcome"]
    first["readings_differ"] = [f for f in first["frames"] if "alternative" in f]
    return first


# LLR PORT
def port_symbols(stream, discards, started, entry_latency, slack=0.0):
    """What the LLR port must show of the symbols that left the selector.

    discards: (cycle, chain) of every datapath reset, disable and mode
    change. started: (chain, frame, symbol) -> cycle of the first beat at
    the port, for the delivered symbols. A symbol enters the LLR output
    entry_latency cycles after it reaches the selector. Returns the symbols
    that a discard removes and the delivered ones that a discard should
    have removed.
    """
    discarded, late = [], []
    for s in stream:
        key = (s["chain"], s["frame"], s["symbol"])
        entry = s["reach"] + entry_latency
        own = [d for d, chain in discards if chain == s["chain"] and d >= entry - slack]
        if not own:
            continue
        first = min(own)
        if key not in started:
            discarded.append(key)
        elif started[key] > first + slack and entry < first - slack:
            late.append(dict(key=key, discard=first, started=started[key]))
    return discarded, late
