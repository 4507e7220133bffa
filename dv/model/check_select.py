import math

import numpy as np

from cupref import files, select
from cupref import waveform as wf

CHECKS = ("select", "stream", "handover")
EV_MODE_CHANGE = 0x01
EV_SW_APPLIED = 0x09
EV_LLR_DROP = 0x10
SELECTOR_EVENTS = (select.EV_FRAME_CUT, select.EV_FRAME_REFUSED, select.EV_HANDOVER_NOT_READY)
CTRL_ENABLE = 1
CTRL_DP_RESET = 2

# A symbol's first beat comes this many cycles after its first bin reaches the selector: 3,200 bins,
# the equalizer's 20 cycles and the LLR output's 6. The selector's own latency from a window end is
# measured on the run.
PORT_PIPE = wf.ACTIVE_BINS + 26
ENTRY_LATENCY = 21  # first bin at the selector to the LLR output
SELECTOR_LATENCY = 8600  # window end to the selector, when no symbol reached the port
LATENCY_RANGE = (PORT_PIPE + 4096, PORT_PIPE + 20000)


class TimeBase:
    """T (samples) of a cycle and back, from slot_t.txt, else T = cycle."""

    def __init__(self, table):
        self.table = table

    def t(self, cycle):
        if self.table is None:
            return float(cycle)
        c, t = self.table
        return float(np.interp(cycle, c, t, left=t[0] + cycle - c[0], right=t[-1] + cycle - c[-1]))

    def cycle(self, t):
        if self.table is None:
            return float(t)
        c, times = self.table
        return float(np.interp(t, times, c, left=c[0] + t - times[0], right=c[-1] + t - times[-1]))

    def due(self, sw_time):
        """Q48.16 T of the first slot with T >= sw_time."""
        cycle = math.ceil(self.cycle(sw_time / 65536.0)) - 2
        while round(self.t(cycle) * 65536) < sw_time:
            cycle += 1
        return cycle, round(self.t(cycle) * 65536)


# LLR PORT
def packets(beats):
    """Packets at the port in order: chain, frame, symbol, drop flag and the cycle of the first beat."""
    out = []
    first = None
    for beat in beats:
        if first is None:
            first = beat
        if beat[3]:
            user = files.unpack_tuser(first[2])
            out.append(dict(chain=user["chain"], frame=user["frame"], symbol=user["symbol"], drop=user["drop"],
                            start=first[0], end=beat[0]))
            first = None
    return out


# TIMELINES
def chain_events(events, chain, code):
    return [e for e in events if e["chain"] == chain and e["code"] == code]


def chain_timeline(ctx, events, tb):
    """Modes, cuts and LLR discards of one chain from its register writes, events and switch marks."""
    chain = ctx["chain"]
    modes = [(-math.inf, select.DISABLED)]
    cuts, discards = [], []
    ctrl = 0
    for cycle, name, value in files.read_regs(ctx["run"] / "regs.txt"):
        if name != "CTRL":
            continue
        # a write completing in cycle n acts from n + 1
        if value & CTRL_DP_RESET and not ctrl & CTRL_DP_RESET:
            modes.append((cycle + 1, select.DISABLED))
            cuts.append((cycle + 1, "dp_reset"))
            discards.append((cycle + 1, chain))
        elif ctrl & CTRL_ENABLE and not value & CTRL_ENABLE and not value & CTRL_DP_RESET:
            cuts.append((cycle + 1, "disable"))
            discards.append((cycle + 1, chain))
        ctrl = value
    for e in chain_events(events, chain, EV_MODE_CHANGE):
        at = tb.cycle(e["t"] / 65536.0)
        modes.append((at, e["data"] & 7))
        discards.append((at, chain))
    for piece in ctx["meta"]["pieces"]:
        if piece["mark"] is not None:
            cuts.append((float(piece["mark"]), "switch"))
    modes.sort()
    return modes, sorted(cuts), sorted(discards)


def window_ends(ctx, tb, modes, record_end):
    """Frames committed by the chain: commit cycle, C, and the window end cycle of every data symbol."""
    meta = ctx["meta"]
    mappers = dict(meta.get("_mappers", {}))
    mappers.update(meta.get("_loop_mappers", {}))
    chain_mode = select.Chain(modes=modes).mode
    out = []
    for piece in meta["pieces"]:
        mapper = mappers.get(piece["id"])
        if mapper is None or not piece.get("segments"):
            continue
        first_t = tb.t(piece["first"])
        guess = int(math.floor((first_t - piece["tx_epoch"]) / wf.FRAME_LEN))
        for number in range(guess - 3, guess + 10 ** 6):
            commit_t = mapper(float(number * wf.FRAME_LEN))
            if not np.isfinite(commit_t):
                if number > guess + 3:
                    break
                continue
            commit = tb.cycle(commit_t)
            if commit >= min(piece["end"], record_end):
                break
            if commit < piece["first"]:
                continue
            cfg = ctx["cfgs"][min(max(number, 0), len(ctx["cfgs"]) - 1)]
            ends = {}
            for s in range(1, wf.SYMS_PER_FRAME):
                end_t = mapper(float(number * wf.FRAME_LEN + s * wf.SYM_LEN + wf.SYM_LEN - cfg["backoff"]))
                if np.isfinite(end_t):
                    ends[s] = tb.cycle(end_t)
            # a disabled chain commits nothing, but a re-anchor may fall inside such a frame
            out.append(dict(number=number, commit=commit, c=commit_t, ends=ends, piece=piece["id"],
                            disabled=chain_mode(commit) == select.DISABLED))
    return out


def measured_latency(frames, port):
    """Window end to the first bin at the selector, from the earliest first beats at the port."""
    deltas = []
    for p in port:
        for f in frames.get(p["chain"], []):
            if f["number"] & 0xFFFF != p["frame"] or p["symbol"] not in f["ends"]:
                continue
            delta = p["start"] - f["ends"][p["symbol"]]
            if LATENCY_RANGE[0] <= delta <= LATENCY_RANGE[1]:
                deltas.append(delta)
    if not deltas:
        return None
    return float(np.min(deltas)) - PORT_PIPE


def model_chains(contexts, frames, timelines, latency):
    chains = []
    for c in sorted(contexts):
        modes, cuts, _ = timelines[c]
        items = []
        for f in frames[c]:
            if f["disabled"]:
                continue
            symbols = [select.Symbol(s, end + latency) for s, end in sorted(f["ends"].items())]
            items.append(select.Frame(c, f["number"], f["commit"], f["c"], symbols))
        # a re-anchor (an entry into SYNC) commits the first sample after it and opens a frame
        previous = select.DISABLED
        for at, mode in modes:
            if mode == select.SYNC and previous != select.SYNC:
                before = [f for f in frames[c] if f["commit"] <= at]
                if before:
                    f = before[-1]
                    symbols = [select.Symbol(s, end + latency) for s, end in sorted(f["ends"].items())
                               if end - wf.FFT_N > at]
                    items.append(select.Frame(c, f["number"], at, f["c"] + (at - f["commit"]), symbols,
                                              reanchor=True))
            previous = mode
        chains.append(select.Chain(items, modes, cuts))
    return chains


def handover_arms(run):
    """ARM records of HANDOVER entries, with the chain that each names (chain 1 also in the single-chain build)."""
    arms = []
    for c in range(2):
        for kind, f in files.read_switch(run / "sw.txt", c) or []:
            if kind == "arm" and len(f) >= 11 and f[2] == "handover":
                arms.append(dict(cycle=int(f[0]), index=int(f[1]), sw_time=int(f[3]), expect=f[10], chain=c))
    return sorted(arms, key=lambda a: a["cycle"])


def applied_events(arms, events):
    """The SW_APPLIED event of each arm: its chain and entry, after its ARM and before the entry is armed again."""
    out = {}
    for n, arm in enumerate(arms):
        later = [a["cycle"] for a in arms[n + 1:] if a["index"] == arm["index"]]
        until = min(later) if later else math.inf
        out[n] = [e for e in events if e["code"] == EV_SW_APPLIED and e["chain"] == arm["chain"] and
                  e["data"] == arm["index"] and arm["cycle"] < e["cycle"] and e["cycle"] <= until]
    return out


def serving_view(run, ctx):
    """(piece, frame) -> (the chain serves the frame by its C, the chain is in TRACK at its first data symbol)."""
    base = run.base
    events = files.read_events(base / "evq.txt") or []
    tb = TimeBase(files.read_slot_times(base / "slot_t.txt"))
    arms = handover_arms(base)
    applied = applied_events(arms, events)
    moves = sorted((arm["sw_time"] / 65536.0, arm["chain"]) for n, arm in enumerate(arms) if applied[n])
    modes = chain_timeline(ctx, events, tb)[0]
    mode = select.Chain(modes=modes).mode
    mappers = dict(ctx["meta"].get("_mappers", {}))
    mappers.update(ctx["meta"].get("_loop_mappers", {}))

    def view(piece, frame):
        c = mappers[piece](float(frame * wf.FRAME_LEN))
        serving = ([chain for t_h, chain in moves if c >= t_h] or [0])[-1]
        first_symbol = tb.cycle(c) + 2 * wf.SYM_LEN + SELECTOR_LATENCY
        return serving == ctx["chain"], mode(first_symbol) == select.TRACK

    return view


# CHECKS
def run_checks(selected, run, cfg, contexts, beats):
    figures, failures = {}, []
    events = files.read_events(run / "evq.txt")
    sel = files.read_sel(run / "sel.txt")
    regs = files.read_regs(run / "regs.txt")
    if events is None:
        return figures, [f"{name}: no evq.txt" for name in selected]
    if any(name == "RESET" for _, name, _ in regs):
        return figures, [f"{name}: the run has a block reset, which the selector checks do not follow"
                         for name in selected]
    tb = TimeBase(files.read_slot_times(run / "slot_t.txt"))
    port = packets(beats)
    record_end = max([p["end"] for p in port] + [ctx["meta"]["first_cycle"] + ctx["meta"]["cycles"]
                                                  for ctx in contexts.values()])
    arms = handover_arms(run)
    applied = applied_events(arms, events)
    margin = float(cfg.get("sel_margin", "64"))

    # the selector's inputs and the model's outcome
    timelines = {c: chain_timeline(ctx, events, tb) for c, ctx in contexts.items()}
    frames = {c: window_ends(ctx, tb, timelines[c][0], record_end) for c, ctx in contexts.items()}
    measured = measured_latency(frames, port)
    latency = SELECTOR_LATENCY if measured is None else measured
    chains = model_chains(contexts, frames, timelines, latency)
    handovers = [select.Handover(tb.cycle(applied[n][0]["t"] / 65536.0), arm["chain"], arm["sw_time"] / 65536.0)
                 for n, arm in enumerate(arms) if applied[n] and arm["chain"] in contexts]
    absent = [arm for n, arm in enumerate(arms) if applied[n] and arm["chain"] not in contexts]
    failures += [f"select: HANDOVER entry {arm['index']} to chain {arm['chain']}, which the build does not have, "
                 "applied" for arm in absent]
    first = select.predict(chains, handovers, margin)
    seen = delivered_frames(first["frames"], port)
    force = {(f["chain"], f["frame"], f["commit"]): seen[n] for n, f in enumerate(first["frames"]) if f["open"]}
    final = select.predict(chains, handovers, margin, force)
    figures["selector_model"] = dict(latency=latency, latency_measured=measured is not None, margin=margin,
                                     handovers=[vars(h) for h in handovers],
                                     frames=[dict(f, seen_passed=seen[n]) for n, f in enumerate(final["frames"])
                                             if f["outcome"] != select.UNDECIDED],
                                     count=final["count"], open=len(force))
    discards = [d for c in timelines for d in timelines[c][2]]
    view = port_view(final["stream"], port, events, discards, margin)
    if "select" in selected:
        f, e = check_outcomes(final, seen, sel, events, cfg, record_end, port, view["lost"])
        figures["select"] = f
        failures += e
    if "stream" in selected:
        f, e = check_stream(final["stream"], port, view, latency)
        figures["stream"] = f
        failures += e
    if "handover" in selected:
        f, e = check_handover(arms, applied, sel, tb)
        figures["handover"] = f
        failures += e
    return figures, failures


def delivered_frames(frames, port):
    """Whether the port shows any symbol of each model frame, matched by chain, number and time."""
    out = []
    for f in frames:
        until = f["end"] if math.isfinite(f["end"]) else math.inf
        out.append(any(p["chain"] == f["chain"] and p["frame"] == f["frame"] & 0xFFFF and
                       f["commit"] <= p["start"] <= until + 3 * wf.FRAME_LEN for p in port))
    return out


def check_outcomes(result, seen, sel, events, cfg, record_end, port, lost):
    failures = []
    figures = dict(outcomes={})
    decided = [(n, f) for n, f in enumerate(result["frames"]) if f["outcome"] != select.UNDECIDED]
    # a passed frame may show nothing when all it passed was dropped or discarded
    streamed = {(chain, frame) for chain, frame, _ in lost}
    for n, f in decided:
        name = f"chain {f['chain']} frame {f['frame']}"
        figures["outcomes"][f"{f['chain']}:{f['frame']}:{f['commit']:.0f}"] = f["outcome"]
        passed = f["outcome"] in (select.PASSED, select.PASSED_CUT)
        if f["open"]:
            continue
        if passed and not seen[n] and (f["chain"], f["frame"]) in streamed:
            failures.append(f"select: {name} (C {f['c']:.1f}) is passed by the model, no symbol of it at the port")
        if not passed and seen[n]:
            failures.append(f"select: {name} (C {f['c']:.1f}) is {f['outcome']} by the model, its symbols reach "
                            "the port")

    # counters
    names = dict(cut="SEL_CUT_COUNT", refused="SEL_REFUSED_COUNT", passed="SEL_PASSED_COUNT")
    if sel is None:
        failures.append("select: no sel.txt")
    else:
        for c, counts in result["count"].items():
            for kind, register in names.items():
                value = sel.get((register, c))
                figures[f"{register}_{c}"] = dict(model=counts[kind], block=value)
                if value is None:
                    failures.append(f"select: no {register} of chain {c} in sel.txt")
                elif value != counts[kind]:
                    failures.append(f"select: {register} of chain {c} is {value}, the model's {counts[kind]}")

    # selector events
    observed = [(e["code"], e["chain"], e["data"] & (7 if e["code"] == select.EV_HANDOVER_NOT_READY else 0xFFFF))
                for e in events if e["code"] in SELECTOR_EVENTS]
    expected = []
    for e in result["events"]:
        # the host pops the FIFO once per symbol, so an event raised near the end of the run may stay in it
        optional = e.get("optional") or e["open"] or e["at"] > record_end - 2 * wf.SYM_LEN
        expected.append(((e["code"], e["chain"], e["data"]), optional))
    figures["events"] = dict(block=observed, model=[dict(key=k, optional=o) for k, o in expected])
    left = list(observed)
    for key, optional in expected:
        match = next((o for o in left if o[:2] == key[:2] and (key[2] is None or o[2] == key[2])), None)
        if match is not None:
            left.remove(match)
        elif not optional:
            failures.append(f"select: event 0x{key[0]:02X} chain {key[1]} data {key[2]} expected, not raised")
    for o in left:
        if not any(k[:2] == o[:2] and (k[2] is None or k[2] == o[2]) for k, optional in expected if optional):
            failures.append(f"select: event 0x{o[0]:02X} chain {o[1]} data {o[2]} raised, the model has none")

    # handover target
    expect = cfg.get("expect_overlap", "none")
    if expect != "none":
        figures["target"], errors = handover_target(result, expect == "on", sel, port, events)
        failures += errors
    return figures, failures


def handover_target(result, overlap, sel, port, events):
    """No frame lost without overlap; with it exactly one frame of the new chain refused and the next passed.

    The model must give the case its kind, and the port must show every symbol of the old chain's last
    frame and of the new chain's first passed one, except those that LLR_DROP names.
    """
    frames = result["frames"]
    failures = []
    moves = []
    serving = 0
    for h in result.get("handovers", []):
        if h["chain"] != serving:
            moves.append(dict(h, old=serving))
        serving = h["chain"]
    if not moves:
        return None, ["select: expect_overlap without a HANDOVER that changes the serving chain"]
    move = moves[0]
    old = [(n, f) for n, f in enumerate(frames) if f["chain"] == move["old"] and f["c"] < move["t_h"] and
           f["outcome"] in (select.PASSED, select.PASSED_CUT)]
    new = [(n, f) for n, f in enumerate(frames) if f["chain"] == move["chain"] and f["c"] >= move["t_h"] and
           f["outcome"] != select.UNDECIDED]
    if not old or len(new) < 2:
        return None, ["select: no passed frame of the old chain before T_h, or fewer than two decided frames of "
                      "the new chain after it"]
    (nl, last), (ng, g), (nn, g_next) = old[-1], new[0], new[1]
    stream = {}
    for s in result["stream"]:
        stream.setdefault((s["chain"], s["frame"]), set()).add(s["symbol"])
    figures = dict(t_h=move["t_h"], last_old=last["frame"], c_last_old=last["c"], first_new=g["frame"],
                   c_first_new=g["c"], overlap_at_terminal=g["c"] - last["c"] < wf.FRAME_LEN,
                   first_new_outcome=g["outcome"], refused_counted=result["count"][move["chain"]]["refused"])
    whole = set(range(1, wf.SYMS_PER_FRAME))
    if stream.get((last["chain"], last["frame"])) != whole or last["outcome"] != select.PASSED:
        failures.append(f"select: the last frame {last['frame']} of the old chain is not passed whole by the model")
    if overlap:
        if g["outcome"] != select.REFUSED_COUNTED:
            failures.append(f"select: expect_overlap on, but frame {g['frame']} of the new chain is {g['outcome']} "
                            "by the model")
        passed_next = g_next
    else:
        if g["outcome"] != select.PASSED:
            failures.append(f"select: expect_overlap off, but frame {g['frame']} of the new chain is {g['outcome']} "
                            "by the model")
        passed_next = g
    if passed_next["outcome"] != select.PASSED or stream.get((passed_next["chain"], passed_next["frame"])) != whole:
        failures.append(f"select: frame {passed_next['frame']} of the new chain is not passed whole by the model")
    dropped = {(e["chain"], (e["data"] >> 7) & 0xFFFF, e["data"] & 0x7F) for e in events if e["code"] == EV_LLR_DROP}
    for f in (last, passed_next):
        shown = {p["symbol"] for p in port if p["chain"] == f["chain"] and p["frame"] == f["frame"] & 0xFFFF}
        shown |= {s for c, frame, s in dropped if c == f["chain"] and frame == f["frame"] & 0xFFFF}
        missing = sorted(whole - shown)
        figures[f"missing_{f['chain']}_{f['frame']}"] = len(missing)
        if missing:
            failures.append(f"select: {len(missing)} symbols of chain {f['chain']} frame {f['frame']} neither at the "
                            f"port nor dropped, first {missing[0]}")
    refused_frame = [p for p in port if p["chain"] == g["chain"] and p["frame"] == g["frame"] & 0xFFFF]
    if overlap and refused_frame:
        failures.append(f"select: {len(refused_frame)} symbols of the refused frame {g['frame']} at the port")
    if sel is not None:
        refused = sel.get(("SEL_REFUSED_COUNT", move["chain"]))
        if refused != (1 if overlap else 0):
            failures.append(f"select: SEL_REFUSED_COUNT of the new chain is {refused}, the target "
                            f"{1 if overlap else 0}")
    return figures, failures


def port_view(stream, port, events, discards, margin):
    """Each packet matched to a symbol of the model's stream, and the reason of every stream symbol not shown."""
    index = {}
    for n, s in enumerate(stream):
        index.setdefault((s["chain"], s["frame"] & 0xFFFF, s["symbol"]), []).append(n)
    dropped = {(e["chain"], (e["data"] >> 7) & 0xFFFF, e["data"] & 0x7F) for e in events if e["code"] == EV_LLR_DROP}
    matched, unknown = [], []
    started = {}
    for p in port:
        key = (p["chain"], p["frame"], p["symbol"])
        candidates = [n for n in index.get(key, []) if stream[n]["reach"] <= p["start"]]
        if not candidates:
            unknown.append(p)
            matched.append(None)
            continue
        matched.append(candidates[-1])
        s = stream[candidates[-1]]
        started[(s["chain"], s["frame"], s["symbol"])] = p["start"]

    # every passed symbol at the port, or dropped, or discarded by its own chain
    discarded, late = select.port_symbols(stream, discards, started, ENTRY_LATENCY, margin)
    discarded = set(discarded)
    lost = []
    last_start = max([p["start"] for p in port], default=0)
    taken = set(n for n in matched if n is not None)
    for n, s in enumerate(stream):
        key = (s["chain"], s["frame"], s["symbol"])
        if n in taken or s["open"] or s["reach"] + PORT_PIPE > last_start:
            continue
        if (s["chain"], s["frame"] & 0xFFFF, s["symbol"]) in dropped or key in discarded:
            continue
        lost.append(key)
    return dict(matched=matched, unknown=unknown, taken=taken, dropped=dropped, discarded=discarded, late=late,
                lost=lost)


def check_stream(stream, port, view, latency):
    """The LLR port against the symbols that the model's selector passes."""
    failures = []
    matched, taken, dropped, lost = view["matched"], view["taken"], view["dropped"], view["lost"]
    for p in view["unknown"][:5]:
        failures.append(f"stream: chain {p['chain']} frame {p['frame']} symbol {p['symbol']} at cycle {p['start']} "
                        "is not passed by the model's selector")

    # port order is selector order
    last = -1
    for p, n in zip(port, matched):
        if n is None:
            continue
        if n <= last:
            failures.append(f"stream: chain {p['chain']} frame {p['frame']} symbol {p['symbol']} out of order")
            break
        last = n

    if lost:
        failures.append(f"stream: {len(lost)} passed symbols neither delivered, dropped nor discarded, first "
                        f"chain {lost[0][0]} frame {lost[0][1]} symbol {lost[0][2]}")
    for item in view["late"][:5]:
        failures.append(f"stream: chain {item['key'][0]} frame {item['key'][1]} symbol {item['key'][2]} started at "
                        f"cycle {item['started']}, after its chain's discard at {item['discard']:.0f}")

    # a drop flag follows a dropped symbol of either chain
    flags_without = 0
    previous = -1
    for p, n in zip(port, matched):
        if n is None:
            continue
        between = [stream[k] for k in range(previous + 1, n) if k not in taken]
        if p["drop"] and not any((s["chain"], s["frame"] & 0xFFFF, s["symbol"]) in dropped for s in between):
            flags_without += 1
        previous = n
    if flags_without:
        failures.append(f"stream: {flags_without} drop flags without a dropped symbol before them")
    figures = dict(model_symbols=len(stream), delivered=len(port), matched=len(taken), unknown=len(view["unknown"]),
                   dropped=len(dropped), discarded=len(view["discarded"]), lost=len(lost), late=len(view["late"]),
                   selector_latency=latency)
    if not port:
        failures.append("stream: no LLR symbol delivered")
    return figures, failures


def check_handover(arms, applied, sel, tb):
    failures = []
    rows = []
    landed = []
    if not arms:
        failures.append("handover: no HANDOVER entry armed")
    for n, arm in enumerate(arms):
        events = applied[n]
        row = dict(index=arm["index"], chain=arm["chain"], sw_time=arm["sw_time"], expect=arm["expect"],
                   applied=len(events))
        if arm["expect"] != "apply":
            if events:
                failures.append(f"handover: entry {arm['index']} ({arm['expect']}) applied at T {events[0]['t']}")
            rows.append(row)
            continue
        if len(events) != 1:
            failures.append(f"handover: entry {arm['index']} to chain {arm['chain']} has {len(events)} SW_APPLIED "
                            "events")
            rows.append(row)
            continue
        due_cycle, due_t = tb.due(arm["sw_time"])
        row.update(applied_t=events[0]["t"], due_t=due_t, due_cycle=due_cycle,
                   error_samples=(events[0]["t"] - due_t) / 65536.0)
        if events[0]["t"] != due_t:
            failures.append(f"handover: entry {arm['index']} applied at T {events[0]['t']}, due on the slot of T "
                            f"{due_t} (cycle {due_cycle})")
        landed.append(arm)
        rows.append(row)
    figures = dict(entries=rows)
    if sel is None:
        failures.append("handover: no sel.txt")
        return figures, failures
    last = max(landed, key=lambda a: a["sw_time"]) if landed else None
    wanted = dict(SEL_HANDOVER_COUNT=len(landed), SEL_HANDOVER_T=last["sw_time"] if last else 0)
    for name, value in wanted.items():
        seen = sel.get((name, None))
        figures[name] = dict(model=value, block=seen)
        if seen != value:
            failures.append(f"handover: {name} is {seen}, expected {value}")
    status = sel.get(("SEL_STATUS", None))
    serving = last["chain"] if last else 0
    figures["serving"] = dict(model=serving, block=None if status is None else status & 1)
    if status is None or status & 1 != serving:
        failures.append(f"handover: SEL_STATUS SERVING is {None if status is None else status & 1}, "
                        f"expected {serving}")
    return figures, failures

