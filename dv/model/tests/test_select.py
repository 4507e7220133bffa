import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import select  # noqa: E402
from cupref.select import ACQUIRE, DISABLED, HOLDOVER, SYNC, TRACK  # noqa: E402

P = 589824  # frame
LAMBDA = 8800  # window end to the selector, the same in both chains
FAILED = []


def latency(backoff):
    """Commit to the first data symbol at the selector: symbol 1's window end plus the pipeline."""
    return 2 * 4608 - backoff + LAMBDA


def frame(chain, number, commit, backoff=32, c=None, reanchor=False, first=None):
    first = commit + latency(backoff) if first is None else first
    return select.Frame(chain, number, commit, commit if c is None else c, select.frame_symbols(first),
                        reanchor=reanchor)


def outcomes(result):
    return {(f["chain"], f["frame"]): f["outcome"] for f in result["frames"]}


def events(result):
    return [(e["code"], e["chain"], e["data"]) for e in result["events"] if not e.get("optional")]


def expect(name, seen, wanted):
    ok = seen == wanted
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {seen}" + ("" if ok else f", expected {wanted}"))
    if not ok:
        FAILED.append(name)


def counts(result):
    return {c: (v["passed"], v["refused"], v["cut"]) for c, v in result["count"].items()}


def stream_frames(result):
    out = {}
    for s in result["stream"]:
        out.setdefault((s["chain"], s["frame"]), []).append(s["symbol"])
    return {k: (min(v), max(v), len(v)) for k, v in out.items()}


def no_overlap():
    # Chain 1's frames start exactly where chain 0's end, T_h between chain 0's frame 1 and frame 2.
    # Frame 20 of chain 1 decides at 2P + 18,000, after frame 1 of chain 0 has left the selector
    # (P + 18,000 + 126 * 4608 + 3199 = P + 601,807).
    t_h = 2 * P - 1000
    chain0 = select.Chain([frame(0, f, f * P) for f in range(4)])
    chain1 = select.Chain([frame(1, 18 + f, f * P) for f in range(4)])
    result = select.Selector([chain0, chain1], [select.Handover(t_h, 1, t_h)]).run()
    o = outcomes(result)
    expect("no overlap: outcomes", o, {(0, 0): "passed", (0, 1): "passed", (0, 2): "refused", (0, 3): "refused",
                                       (1, 18): "refused", (1, 19): "refused", (1, 20): "passed",
                                       (1, 21): "passed"})
    expect("no overlap: counters", counts(result), {0: (2, 0, 0), 1: (2, 0, 0)})
    expect("no overlap: events", events(result), [])
    expect("no overlap: stream", stream_frames(result), {(0, 0): (1, 127, 127), (0, 1): (1, 127, 127),
                                                         (1, 20): (1, 127, 127), (1, 21): (1, 127, 127)})
    order = []
    for s in result["stream"]:
        if not order or order[-1] != (s["chain"], s["frame"]):
            order.append((s["chain"], s["frame"]))
    expect("no overlap: frame order at the selector", order, [(0, 0), (0, 1), (1, 20), (1, 21)])
    expect("no overlap: serving", result["serving"], 1)


def overlap():
    # Chain 1 runs 200,000 samples ahead of chain 0. Frame 20 starts at P + 389,824 >= T_h and
    # decides at P + 407,824, while frame 1 of chain 0 (C = P < T_h) passes until P + 601,807.
    t_h = P + 300000
    chain0 = select.Chain([frame(0, f, f * P) for f in range(4)])
    chain1 = select.Chain([frame(1, 19 + f, f * P + P - 200000) for f in range(4)])
    result = select.Selector([chain0, chain1], [select.Handover(t_h, 1, t_h)]).run()
    o = outcomes(result)
    expect("overlap: outcomes", o, {(0, 0): "passed", (0, 1): "passed", (0, 2): "refused", (0, 3): "refused",
                                    (1, 19): "refused", (1, 20): "refused_counted", (1, 21): "passed",
                                    (1, 22): "passed"})
    expect("overlap: counters", counts(result), {0: (2, 0, 0), 1: (2, 1, 0)})
    expect("overlap: events", events(result), [(select.EV_FRAME_REFUSED, 1, 20)])
    expect("overlap: the last old frame is whole", stream_frames(result)[(0, 1)], (1, 127, 127))


def boundary():
    # Frame 20 starts 3,000 samples before frame 1 of chain 0 ends at the terminal. Only its preamble
    # overlaps, its symbol 1 reaches the selector at 2P + 15,000, after the old frame has left at
    # 2P + 11,983, and it passes. Started 7,000 samples before the end, it decides at 2P + 11,000
    # and is refused.
    t_h = 2 * P - 10000
    chain0 = select.Chain([frame(0, f, f * P) for f in range(3)])
    late = select.Chain([frame(1, 20, 2 * P - 3000)])
    result = select.Selector([chain0, late], [select.Handover(t_h, 1, t_h)]).run()
    expect("preamble overlap: passed", outcomes(result)[(1, 20)], "passed")
    early = select.Chain([frame(1, 20, 2 * P - 7000)])
    result = select.Selector([chain0, early], [select.Handover(t_h, 1, t_h)]).run()
    expect("symbol 1 overlaps: refused", outcomes(result)[(1, 20)], "refused_counted")

    # a decision 17 cycles before the old frame leaves is open with a margin of 64 cycles
    commit = 2 * P + 11983 - 18000 - 17
    edge = select.Chain([frame(1, 20, commit)])
    result = select.Selector([chain0, edge], [select.Handover(t_h, 1, t_h)], margin=64).run()
    f = [x for x in result["frames"] if x["chain"] == 1][0]
    expect("decision at the edge: open", (f["outcome"], f["open"]), ("refused_counted", True))
    forced = select.Selector([chain0, edge], [select.Handover(t_h, 1, t_h)], margin=64).run(
        force={(1, 20, float(commit)): True})
    expect("decision at the edge, forced", (outcomes(forced)[(1, 20)], counts(forced)[1]), ("passed", (1, 0, 0)))
    clear = select.Selector([chain0, early], [select.Handover(t_h, 1, t_h)], margin=64).run()
    expect("decision 983 cycles inside: not open", [x["open"] for x in clear["frames"] if x["chain"] == 1], [False])


def cuts():
    # H1: HANDOVER to chain 1 and a SATELLITE switch of chain 0 at one sample, inside symbol 65 of
    # frame 0 (it reaches at 18,000 + 64 * 4608 = 312,912). Chain 0 re-anchors 10 cycles later into
    # ACQUIRE. Without the cut frame 0 would stay in flight and refuse every frame of chain 1.
    t = 315000
    for reason in ("switch", "dp_reset", "disable"):
        reanchored = [frame(0, 900, t + 10, reanchor=True, first=t + 20000)] if reason == "switch" else []
        chain0 = select.Chain([frame(0, 0, 0)] + reanchored,
                              modes=[(-1e9, TRACK), (t + 1, ACQUIRE if reason == "switch" else DISABLED)],
                              cuts=[(t, reason)])
        chain1 = select.Chain([frame(1, 10 + f, 400000 + f * P) for f in range(3)])
        result = select.Selector([chain0, chain1], [select.Handover(t, 1, t)]).run()
        o = outcomes(result)
        expect(f"H1 {reason}: outcomes", {k: v for k, v in o.items() if k[0] == 1 or v != "refused"},
               {(0, 0): "passed_cut", (1, 10): "passed", (1, 11): "passed", (1, 12): "passed"})
        expect(f"H1 {reason}: symbols 1 to 64 delivered", stream_frames(result)[(0, 0)], (1, 64, 64))
        expect(f"H1 {reason}: counters", counts(result), {0: (1, 0, 1), 1: (3, 0, 0)})
        expect(f"H1 {reason}: events", events(result), [(select.EV_FRAME_CUT, 0, 0)])

    # loss of lock: TRACK to HOLDOVER at 500,000, in symbol 105 of frame 0
    chain0 = select.Chain([frame(0, 0, 0), frame(0, 1, P)], modes=[(-1e9, TRACK), (500000, HOLDOVER)])
    result = select.Selector([chain0, select.Chain()]).run()
    expect("leave TRACK: frame 0 cut, frame 1 refused", outcomes(result), {(0, 0): "passed_cut", (0, 1): "refused"})
    expect("leave TRACK: symbols", stream_frames(result)[(0, 0)], (1, 104, 104))

    # a cut before the first data symbol: not counted
    chain0 = select.Chain([frame(0, 0, 0)], cuts=[(5000, "dp_reset")], modes=[(-1e9, TRACK), (5001, DISABLED)])
    result = select.Selector([chain0, select.Chain()]).run()
    expect("cut before the decision", (outcomes(result), counts(result)[0]), ({(0, 0): "cut_undecided"}, (0, 0, 0)))


def h2_orders():
    # H2: chain 0 with B = 16, chain 1 with B = 200; F0 starts 100 samples before T_h, G at T_h.
    # G's symbol 1 reaches the selector 84 cycles before F0's, and the outcome is the same either way.
    t_h = 1000000
    for b0, b1, name in ((16, 200, "G first"), (200, 16, "F0 first"), (32, None, "same cycle")):
        f0 = frame(0, 5, t_h - 100, backoff=b0)
        g = frame(1, 40, t_h, backoff=b1) if b1 is not None else frame(1, 40, t_h, first=f0.symbols[0].reach)
        g_next = frame(1, 41, t_h + P, backoff=b1 or 32)
        first = ("G", g.symbols[0].reach) if g.symbols[0].reach < f0.symbols[0].reach else ("F0", f0.symbols[0].reach)
        result = select.Selector([select.Chain([f0]), select.Chain([g, g_next])], [select.Handover(t_h, 1, t_h)]).run()
        expect(f"H2 {name} ({first[0]} decides at +{first[1] - t_h:.0f})", outcomes(result),
               {(0, 5): "passed", (1, 40): "refused_counted", (1, 41): "passed"})
        expect(f"H2 {name}: F0 whole", stream_frames(result)[(0, 5)], (1, 127, 127))


def not_ready():
    # HANDOVER to chain 1 while it acquires: it applies, HANDOVER_NOT_READY carries ACQUIRE, frame 30
    # is refused without a count, and the first frame whose symbol 1 finds TRACK (31) passes.
    # Chain 0's frame 2 (C < T_h) still passes whole.
    t_h = 2 * P + 100000
    c30 = t_h + 50000
    chain0 = select.Chain([frame(0, f, f * P) for f in range(5)])
    chain1 = select.Chain([frame(1, 30, c30), frame(1, 30, c30 + 30000, reanchor=True, first=c30 + 60000),
                           frame(1, 31, c30 + P), frame(1, 32, c30 + 2 * P)],
                          modes=[(-1e9, ACQUIRE), (c30 + 30000, SYNC), (c30 + P + 13000, TRACK)])
    result = select.Selector([chain0, chain1], [select.Handover(t_h, 1, t_h)]).run()
    o = outcomes(result)
    expect("not ready: outcomes", o, {(0, 0): "passed", (0, 1): "passed", (0, 2): "passed", (0, 3): "refused",
                                      (0, 4): "refused", (1, 30): "refused", (1, 31): "passed", (1, 32): "passed"})
    expect("not ready: events", events(result), [(select.EV_HANDOVER_NOT_READY, 1, ACQUIRE)])
    expect("not ready: counters", counts(result), {0: (3, 0, 0), 1: (2, 0, 0)})


def to_serving():
    # A HANDOVER naming chain 0 while chain 0 serves changes nothing; a later one to chain 1 works
    # as usual, with chain 0 as the serving chain before it.
    chain0 = select.Chain([frame(0, f, f * P) for f in range(5)])
    chain1 = select.Chain([frame(1, 50 + f, f * P + 250000) for f in range(5)])
    plain = select.Selector([chain0, chain1]).run()
    same = select.Selector([chain0, chain1], [select.Handover(300000, 0, 300000)]).run()
    expect("to the serving chain: nothing changes", (outcomes(same), counts(same), events(same), same["serving"]),
           (outcomes(plain), counts(plain), [], 0))
    t_h = 2 * P + 300000
    both = select.Selector([chain0, chain1], [select.Handover(300000, 0, 300000),
                                              select.Handover(t_h, 1, t_h)]).run()
    o = outcomes(both)
    expect("then to chain 1", ([k for k, v in o.items() if v == "passed"], counts(both)),
           ([(0, 0), (0, 1), (0, 2), (1, 53), (1, 54)], {0: (3, 0, 0), 1: (2, 0, 0)}))


def readings():
    # The old chain is in HOLDOVER when its frame 1 commits before T_h. If its symbols reach the
    # selector, frame 1 is refused at symbol 1 and G passes. If not, frame 1 stays in flight and
    # refuses G. The specification does not say which, so G is open.
    t_h = P + 100000
    chain0 = select.Chain([frame(0, 0, 0), frame(0, 1, P)], modes=[(-1e9, TRACK), (100000, HOLDOVER)])
    chain1 = select.Chain([frame(1, 7, P + 150000)])
    result = select.predict([chain0, chain1], [select.Handover(t_h, 1, t_h)])
    g = [f for f in result["frames"] if f["chain"] == 1][0]
    expect("readings: G open", (g["outcome"], g["open"], g.get("alternative")), ("passed", True, "refused_counted"))
    expect("readings: frame 0 cut", outcomes(result)[(0, 0)], "passed_cut")


def llr_discard():
    # H3: chain 0 serves with symbols queued behind a stalled sink when chain 1 goes from SYNC to
    # TRACK. Only chain 0's own mode change may discard chain 0's queued symbols.
    stream = [dict(chain=0, frame=3, symbol=n, reach=1000.0 * n) for n in range(1, 6)]
    started = {(0, 3, 1): 4300, (0, 3, 2): 9000, (0, 3, 3): 9800, (0, 3, 4): 10500, (0, 3, 5): 11200}
    discarded, late = select.port_symbols(stream, [(3500, 1)], started, 3226)
    expect("H3 other chain's mode change: nothing discarded", (discarded, late), ([], []))
    # chain 0's own mode change at 6,000: symbol 1 had started, symbols 2 and 3 (entered at 5,226
    # and 6,226... symbol 3 enters after it) -- symbol 2 must go, and it was delivered
    discarded, late = select.port_symbols(stream, [(6000, 0)], started, 3226)
    expect("own mode change: delivered symbol 2 should have been discarded",
           ([x["key"] for x in late], discarded), ([(0, 3, 2)], []))
    kept = {k: v for k, v in started.items() if k != (0, 3, 2)}
    discarded, late = select.port_symbols(stream, [(6000, 0)], kept, 3226)
    expect("own mode change: symbol 2 discarded", (discarded, late), ([(0, 3, 2)], []))


def main():
    no_overlap()
    overlap()
    boundary()
    cuts()
    h2_orders()
    not_ready()
    to_serving()
    readings()
    llr_discard()
    if FAILED:
        sys.exit(f"selector self-test failed: {FAILED}")


if __name__ == "__main__":
    main()
