#!/usr/bin/env python3
import argparse
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import check_select  # noqa: E402
from cupref import acq, closed, config, ephem, files, frontend, loops, rx, targets  # noqa: E402
from cupref import waveform as wf  # noqa: E402

SAMPLE_RATE = 400e6
CARRIER_HZ = {"ka": 20e9, "ku": 12e9}
CHECKS = ("framing", "llr", "evm", "window", "cfo", "arrival", "prefix", "metrics", "acq", "preamble_t", "switch",
          "profile", "holdover", "boundary")
DEFAULT_CHECKS = ("framing", "llr", "evm", "window")
BOTH_CHAINS = ("framing", "llr", "evm")  # each symbol against its own chain's reference
NEEDS_RECEIVER = ("llr", "evm", "window", "metrics", "acq", "preamble_t", "switch", "profile", "holdover")
EV_ACQ_DONE = 0x0C
EV_ACQ_FAIL = 0x0D
SWITCH_FCW_HZ = 1.0  # ephemeris FCW against the model's segment at the switch
SWITCH_DELAY_SAMPLES = 1e-3
ACQ_RESULT_CYCLES = 30000  # a result comes at most this long after its preamble

# LIMITS
SIGN_MIN_MAGNITUDE = 4
SIGN_AGREEMENT = 0.999
MEAN_ABS_DIFF = 1.0
EVM_MARGIN_DB = 0.5
MARK_SLACK = 4  # cycles after a switch mark in which a started LLR packet or trace still belongs before it


def frame_configs(cfg):
    frames = int(cfg["frames"])
    mods = wf_list(cfg["mods"], frames)
    roots = [int(r) for r in wf_list(cfg["zc_root"], frames)]
    return [dict(modulation=mods[f], zc_root=roots[f], backoff=int(cfg["backoff"]),
                 llr_scale=int(cfg["llr_scale"]), wiener_set=int(cfg["wiener_set"]))
            for f in range(frames)]


def wf_list(value, frames):
    items = config.as_list(value)
    return [items[min(f, len(items) - 1)] for f in range(frames)]


def tap_offsets(cfg, key="taps", default="0:0:0"):
    """Tap delays relative to the link's first path, from 'delay:gain_db:phase_deg,...'."""
    spec = cfg.get(key, default)
    delays = []
    for item in spec.replace(" ", "").split(","):
        if item:
            delays.append(float(item.split(":")[0]))
    delays = np.array(delays)
    first = float(cfg.get(f"{key}_first_path", delays.min()))
    return delays.min() - first, delays.max() - first


def db(value):
    return 10.0 * math.log10(value) if value > 0 else -math.inf


# RECORDS OF ONE CHAIN
SHARED_RECORDS = ("sw.txt", "evq.txt", "llr.txt", "obs.txt", "case.cfg", "sel.txt", "report.json")
SATELLITE_B = {"tx.txt": "tx_b.txt", "tx_bits.npz": "tx_bits_b.npz", "tx_syms.npz": "tx_syms_b.npz"}


class ChainDir:
    """A run folder as one chain sees it: run / name gives that chain's record."""

    def __init__(self, base, chain=0):
        self.base = pathlib.Path(base)
        self.chain = chain

    def __truediv__(self, name):
        if self.chain == 0 or name in SHARED_RECORDS:
            return self.base / name
        if name in SATELLITE_B:
            return self.base / SATELLITE_B[name]
        own = self.base / config.record(name, self.chain)
        if name == "slot_t.txt" and not own.exists():
            return self.base / name
        return own

    def __str__(self):
        return str(self.base)


def chain_of(run):
    return getattr(run, "chain", None)


# REFERENCE RUN
def epoch_tx_epoch(regs, first, end, default):
    """TX_EPOCH written last before the end of the epoch, in samples."""
    low = high = None
    for cycle, name, value in regs:
        if first <= cycle < end or (first == 0 and cycle < end):
            if name == "TX_EPOCH_LO":
                low = value
            elif name == "TX_EPOCH_HI":
                high = value
    if low is None and high is None:
        return default
    word = ((high or 0) << 32) | (low or 0)
    return files.to_signed(word, 64) / ephem.T_ONE


def slot_times(table, first, end):
    """T in samples of the slots of cycles first .. end - 1, from slot_t.txt or T = (c - first)."""
    cycles = np.arange(first, end, dtype=float)
    if table is None:
        return cycles - first
    c, t = table
    sel = (c >= first) & (c < end)
    if np.count_nonzero(sel) < 2:
        return cycles - first
    c, t = c[sel].astype(float), t[sel]
    times = np.interp(cycles, c, t)
    times = np.where(cycles < c[0], t[0] + cycles - c[0], times)
    return np.where(cycles > c[-1], t[-1] + cycles - c[-1], times)


def arm_record(f):
    return dict(cycle=int(f[0]), index=int(f[1]), kind=f[2], sw_time=int(f[3]), lead=float(f[4]), sat=int(f[5]),
                new_epoch=int(f[6]), epoch_t=int(f[7]), new_root=int(f[8]), root=int(f[9]), expect=f[10])


def switch_events(run):
    """Applied switches of the chain as dicts with the mark cycle and the arm record, in mark order.

    HANDOVER entries move no chain and are listed apart.
    """
    records = files.read_switch(run / "sw.txt", chain_of(run))
    if records is None:
        return None
    arms, marks, channel, handovers = [], [], [], []
    for kind, f in records:
        if kind == "arm" and len(f) >= 11 and f[2] == "handover":
            handovers.append(arm_record(f))
        elif kind == "arm" and len(f) >= 11:
            arms.append(arm_record(f))
        elif kind == "mark" and len(f) >= 2:
            marks.append(dict(cycle=int(f[0]), slot_t=int(f[1])))
        elif kind == "channel" and len(f) >= 2:
            channel.append(dict(cycle=int(f[0]), sat=int(f[1])))
    for mark in marks:
        before = [a for a in arms if a["sw_time"] <= mark["slot_t"] and a["cycle"] < mark["cycle"]]
        mark["arm"] = max(before, key=lambda a: a["sw_time"]) if before else None
    return dict(arms=arms, marks=marks, channel=channel, handovers=handovers)


def pieces_of_epoch(first, end, switches):
    """Cycle ranges of an epoch split at the switch marks, each with its mark (or None)."""
    marks = [] if switches is None else [m for m in switches["marks"] if first < m["cycle"] < end]
    bounds = [first] + [m["cycle"] for m in marks] + [end]
    return [(bounds[n], bounds[n + 1], None if n == 0 else marks[n - 1]) for n in range(len(bounds) - 1)]


def run_reference(run, cfg, truth, sync, interpolator="ideal", receive=True):
    """The reference receiver over the record, part by part. Without receive only the mappings are made."""
    first_cycle, slots = files.read_input(run / "in.txt")
    regs = files.read_regs(run / "regs.txt")
    if chain_of(run):
        resets = [r for r in files.read_regs(run.base / "regs.txt") if r[1] == "RESET"]
        regs = sorted([r for r in regs if r[1] != "RESET"] + resets, key=lambda r: r[0])
    segments = ephem.read_eph(run / "eph.txt").segments
    if not segments:
        raise SystemExit("no ephemeris segment in eph.txt")
    table = files.read_slot_times(run / "slot_t.txt")
    switches = switch_events(run)
    results = []
    meta = dict(first_cycle=first_cycle, cycles=int(slots.size), epochs=[], pieces=[], attempts=[],
                loop_trace=[], frame_arrivals=[], frame_results=[], losses=[], steps=[])
    piece_id = 0
    for first, end in files.epochs(regs, first_cycle + slots.size):
        times = slot_times(table, first, end)
        t_one = ephem.T_ONE
        armed = [s for s in segments if (first == 0 or s.arm_t >= first * t_one) and s.arm_t < end * t_one]
        tx_epoch = epoch_tx_epoch(regs, first, end, float(cfg["tx_epoch"]))
        meta["epochs"].append(dict(first=first, end=end, tx_epoch=tx_epoch))
        carried = []
        for piece_first, piece_end, mark in pieces_of_epoch(first, end, switches):
            arm = None if mark is None else mark["arm"]
            if arm is not None and arm["kind"] == "sat":
                # the switch loads its own segment and discards the old satellite's pending one
                carried = [ephem.Segment(s.start, s.doppler, s.delay)
                           for s in armed if s.switch and s.start == arm["sw_time"]]
            if arm is not None and arm["new_epoch"]:
                tx_epoch = files.to_signed(arm["epoch_t"], 64) / t_one
            lower = -np.inf if mark is None else piece_first * t_one
            mine = carried + [ephem.Segment(s.start, s.doppler, s.delay, s.arm_t - first * t_one)
                              for s in armed if not s.switch and lower <= s.arm_t < piece_end * t_one]
            eph = ephem.Ephemeris(mine)
            carried = [ephem.Segment(x.start, x.doppler, x.delay) for x in eph.segments]
            lo = max(piece_first - first_cycle, 0)
            record = slots[lo:piece_end - first_cycle]
            piece_times = times[lo + first_cycle - first:piece_end - first]
            meta["pieces"].append(dict(id=piece_id, first=piece_first, end=piece_end, tx_epoch=tx_epoch,
                                       segments=len(eph.segments), rejected=len(eph.rejected),
                                       mark=None if mark is None else mark["cycle"],
                                       mark_t=None if mark is None else mark["slot_t"] / t_one))
            meta.setdefault("_mappers", {})[piece_id] = tx_mapper(tx_epoch, eph, times)
            meta.setdefault("_ephemeris", {})[piece_id] = eph
            sat = sum(1 for c in (switches or {}).get("channel", []) if c["cycle"] <= piece_first)
            piece_truth = files.read_truth(run / "truth.txt", sat)

            # first frame whose first path arrives wholly inside this part, on the truth's cycle line
            full = [f for f in sorted(piece_truth) if piece_truth[f]["arrival_t"] / t_one >= piece_first]
            meta["pieces"][-1]["first_full_frame"] = full[0] if full else None
            if eph.segments and record.size and receive:
                meta["pieces"][-1]["sat"] = sat
                bypass = cfg.get("acq_bypass", "on") != "off" and mark is None
                # a part after a switch starts on the switch slot, on which the resampler re-anchors
                piece_results = run_piece(record, piece_times, tx_epoch, eph, cfg,
                                          piece_truth if first == 0 else {}, sync, interpolator, bypass, meta,
                                          run, anchor=None if mark is None else 0)
                for r in piece_results:
                    # Window starts on the testbench's cycle line, which the truth uses
                    r.window_start += first
                    r.piece = piece_id
                results += piece_results
            piece_id += 1
    return results, meta


def tx_mapper(tx_epoch, eph, times):
    """Receive T (samples) of a TX index on the ephemeris mapping of a part of the record."""
    def delay_fn(t):
        return eph.delay(np.asarray(t) * float(ephem.T_ONE))

    mapping = frontend.Mapping(tx_epoch, delay_fn, times[::64]) if eph.segments else None

    def mapper(m):
        return float(mapping(np.array([m]))[0]) if eph.segments else np.nan

    return mapper


def loop_latency(run):
    """Cycles from a symbol's window start to its loop update, from corr.txt and win.txt, else the default.

    The record of symbol n comes while symbol n + 1 passes the derotator,
    so the update is looked for between 4,224 and 8,832 cycles after the
    window start of n (sample 384 with the default backoff).
    """
    corr = files.read_table(run / "corr.txt", ("cycle", "fcw", "delay", "acq"))
    win = files.read_win(run / "win.txt")
    if corr is None or win is None:
        return closed.LOOP_LATENCY
    starts = np.sort(win["cycle"][win["mode"] == targets.MODE_TRACK].astype(np.int64))
    gaps = []
    for cycle, acq_flag in zip(corr["cycle"].astype(np.int64), corr["acq"].astype(np.int64)):
        if acq_flag:
            continue
        before = starts[(starts < cycle) & (starts >= cycle - 2 * wf.SYM_LEN)]
        gaps += [int(cycle - b) for b in before if wf.SYM_LEN - wf.CP_LEN // 2 - 32 <= cycle - b <= 2 * wf.SYM_LEN]
    return int(np.median(gaps)) if gaps else closed.LOOP_LATENCY


def loop_config(cfg):
    regs = {}
    for key, name in (("loop_ctrl", "LOOP_CTRL"), ("gear_sched0", "GEAR_SCHED0"), ("gear_sched1", "GEAR_SCHED1"),
                      ("lock_cfg", "LOCK_CFG"), ("lol_cfg", "LOL_CFG"), ("fl_lock_cfg", "FL_LOCK_CFG"),
                      ("fl_lol_cfg", "FL_LOL_CFG"), ("tl_lock_cfg", "TL_LOCK_CFG"), ("tl_lol_cfg", "TL_LOL_CFG")):
        if key in cfg:
            regs[name] = int(cfg[key], 0)
    for g in range(4):
        for kind in ("fl", "tl"):
            if f"{kind}_gear{g}" in cfg:
                regs[f"{kind.upper()}_GEAR{g}"] = int(cfg[f"{kind}_gear{g}"], 0)
    return loops.Config(regs)


def acq_config(cfg):
    regs = {}
    for key in ("acq_window", "acq_ac_threshold", "acq_peak_threshold", "acq_agree_tol", "acq_fp_threshold"):
        if key in cfg:
            regs[key.upper()] = int(cfg[key], 0)
    return acq.Config.from_regs(regs)


def run_piece(slots, times, tx_epoch, eph, cfg, truth, sync, interpolator, bypass, meta, run, anchor=None):
    t_one = float(ephem.T_ONE)

    def delay_fn(t):
        return eph.delay(np.asarray(t) * t_one)

    def fcw_fn(t):
        return eph.fcw(np.asarray(t) * t_one)

    if sync == "loops":
        latency = loop_latency(run)
        meta["loop_latency"] = latency
        receiver = closed.ClosedLoop(slots, times, tx_epoch, fcw_fn, delay_fn, frame_configs(cfg),
                                     loop_config(cfg), acq_config(cfg), bypass=bypass, interpolator=interpolator,
                                     latency=latency, prof_threshold=int(cfg.get("prof_threshold", "0x1000"), 0),
                                     anchor=anchor)
        results = receiver.run()
        meta["pieces"][-1]["first_sample"] = receiver.first_sample
        meta.setdefault("_loop_mappers", {})[meta["pieces"][-1]["id"]] = receiver.commit_mapper()
        meta["attempts"] += [dict(a.as_dict(), piece=meta["pieces"][-1]["id"], sat=meta["pieces"][-1]["sat"])
                             for a in receiver.attempts]
        meta["frame_arrivals"] += [dict(a, piece=meta["pieces"][-1]["id"]) for a in receiver.frame_arrivals]
        meta["frame_results"] += [dict(r, piece=meta["pieces"][-1]["id"]) for r in receiver.frame_results]
        meta["losses"] += receiver.losses
        meta["steps"] += [dict(s, piece=meta["pieces"][-1]["id"]) for s in receiver.steps]
        slot_t = np.interp([t[0] for t in receiver.trace], np.arange(times.size), times)
        meta["loop_trace"] += [dict(slot_t=float(at), freq=t[1], delay=t[2], locked=bool(t[3]), gear=int(t[4]))
                               for at, t in zip(slot_t, receiver.trace)]
        return results

    extra_delay = None
    if sync == "truth" and truth:
        frames = sorted(truth)
        m_start = np.array([f * wf.FRAME_LEN for f in frames], dtype=float)
        arrival = np.array([truth[f]["arrival_t"] / t_one for f in frames])
        grid_times = times[::64]
        predicted = frontend.rx_position(m_start, tx_epoch, delay_fn, times=grid_times)
        correction = arrival - predicted

        def extra_delay(m):
            return np.interp(m, m_start, correction)

        doppler = np.array([truth[f]["doppler_hz"] for f in frames]) / SAMPLE_RATE
        rate = np.array([truth[f]["doppler_rate"] for f in frames]) / SAMPLE_RATE / SAMPLE_RATE

        def fcw_fn(t):  # noqa: F811
            t = np.asarray(t, dtype=float)
            index = np.clip(np.searchsorted(arrival, t) - 1, 0, len(frames) - 1)
            return doppler[index] + rate[index] * (t - arrival[index])

    return rx.receive(slots, times, tx_epoch, fcw_fn, delay_fn, frame_configs(cfg),
                      extra_delay=extra_delay, interpolator=interpolator)


# FRAMING
def piece_finder(meta):
    """Piece of a packet or traced symbol from its first cycle and its frame and symbol.

    A symbol that starts at the port after a switch mark still belongs to
    the part before it when its window, on that part's own mapping, ended
    before the mark.
    """
    pieces = meta["pieces"]
    starts = np.array([p["first"] + (MARK_SLACK if p["mark"] is not None else 0) for p in pieces[1:]],
                      dtype=np.int64)
    mappers = meta.get("_mappers", {})

    def find(cycle, frame, symbol):
        cycle, frame, symbol = np.atleast_1d(cycle), np.atleast_1d(frame), np.atleast_1d(symbol)
        index = np.searchsorted(starts, cycle, side="right")
        for n in np.flatnonzero(index > 0):
            piece = pieces[index[n]]
            before = mappers.get(pieces[index[n] - 1]["id"])
            if piece["mark"] is None or before is None:
                continue
            end = before(float(frame[n]) * wf.FRAME_LEN + (float(symbol[n]) + 1) * wf.SYM_LEN)
            if np.isfinite(end) and end <= piece["mark_t"]:
                index[n] -= 1
        return index

    return find


def check_framing(beats, cfgs, status, piece_of=lambda cycle, frame, symbol: [0], chain=None):
    """Whole symbols of one chain's beats. With chain (two-chain build) TUSER bit 29 must be it, and the
    drop flags are left to the stream check, because a drop in one chain flags a symbol of either."""
    errors = []
    warnings = []
    beyond = 0
    symbols = {}
    current = []
    previous = None
    piece = None
    drops = 0
    for beat in beats:
        current.append(beat)
        if beat[3]:
            key, llrs, err = parse_symbol(current, cfgs, chain)
            errors += err
            first_cycle = current[0][0]
            current = []
            if key is None:
                continue
            where = int(piece_of(first_cycle, key[0], key[1])[0])
            if where != piece:
                piece = where
                previous = None
            key = (piece,) + key
            if key in symbols:
                errors.append(f"symbol {key} delivered twice")
            order = key[1] * wf.SYMS_PER_FRAME + key[2]
            user = files.unpack_tuser(beat[2])
            if previous is not None and order <= previous:
                errors.append(f"symbol {key} out of order")
            if user["drop"] and chain is None:
                drops += 1
                expected = previous + 1 if previous is not None else None
                if expected is not None and expected % wf.SYMS_PER_FRAME == 0:
                    expected += 1
                if expected is not None and order == expected:
                    errors.append(f"symbol {key} has the drop flag without a missing symbol")
            previous = order
            if key[1] >= len(cfgs):
                beyond += 1
            else:
                symbols[key] = llrs
    if current:
        warnings.append(f"{len(current)} beats after the last TLAST, the run ended inside a packet")
    if beyond:
        warnings.append(f"{beyond} symbols of frames after the transmitted ones")
    count = status.get("LLR_DROP_COUNT")
    if count is not None and drops > count and chain is None:
        errors.append(f"{drops} drop flags against a drop count of {count}")
    return symbols, errors, drops, warnings


def parse_symbol(beats, cfgs, chain=None):
    """A symbol's key and LLRs from its beats, checked on arrays; a symbol with any fault takes the
    beat-by-beat parse, so that its errors read the same."""
    tuser = np.array([b[2] for b in beats], dtype=np.int64)
    symbol, frame = tuser & 0x7F, (tuser >> 7) & 0xFFFF
    modulation, drop = (tuser >> 23) & 3, (tuser >> 25) & 1
    count, zero = ((tuser >> 26) & 7) + 1, (tuser >> 29) & 7
    own = (tuser >> 29) & 1
    key = (int(frame[0]), int(symbol[0]))
    same = all(np.all(field == field[0]) for field in (symbol, frame, modulation, drop, own))
    if chain is None:
        tags_ok = not np.any(zero)
    else:
        tags_ok = not np.any((tuser >> 30) & 3) and np.all(own == chain)
    columns_ok = all(len(b) <= 4 or b[4] is None or b[4] == int(own[0]) for b in beats)
    if not (same and tags_ok and columns_ok and 1 <= key[1] < wf.SYMS_PER_FRAME):
        return parse_symbol_by_beat(beats, cfgs, chain)
    transmitted = cfgs[min(key[0], len(cfgs) - 1)]["modulation"]
    q = wf.BITS_PER_BIN[wf.MODULATIONS[int(modulation[0])]]
    total = wf.data_bins(key[1]).size * q
    want = np.minimum(8, total - 8 * np.arange(len(beats)))
    tdata = np.array([b[1] for b in beats], dtype=np.int64)
    values = (tdata[:, None] >> (6 * np.arange(8))) & 0x3F
    values = np.where(values & 0x20, values - 0x40, values)
    unused = np.arange(8)[None, :] >= count[:, None]
    if (int(modulation[0]) != wf.MOD_CODE[transmitted] or len(beats) != -(-total // 8) or np.any(count != want)
            or np.any(values == -32) or np.any(values[unused] != 0)):
        return parse_symbol_by_beat(beats, cfgs, chain)
    return key, values.ravel()[:total].reshape(-1, q), []


def parse_symbol_by_beat(beats, cfgs, chain=None):
    errors = []
    users = [files.unpack_tuser(b[2]) for b in beats]
    first = users[0]
    key = (first["frame"], first["symbol"])
    for beat, u in zip(beats, users):
        if (u["frame"], u["symbol"], u["modulation"], u["drop"], u["chain"]) != \
                (first["frame"], first["symbol"], first["modulation"], first["drop"], first["chain"]):
            errors.append(f"symbol {key}: TUSER changes inside the packet")
            break
        if chain is None and u["zero"]:
            errors.append(f"symbol {key}: TUSER bits 31:29 not zero")
            break
        if chain is not None and (u["high"] or u["chain"] != chain):
            errors.append(f"symbol {key} of chain {chain}: TUSER bits 31:29 are {u['zero']:03b}")
            break
        if len(beat) > 4 and beat[4] is not None and beat[4] != u["chain"]:
            errors.append(f"symbol {key}: chain column {beat[4]} against TUSER bit 29 {u['chain']}")
            break
    if not 1 <= key[1] < wf.SYMS_PER_FRAME:
        return None, None, errors + [f"symbol {key}: no such data symbol"]
    # frames after the transmitted ones carry noise only; their framing is still checked
    modulation = cfgs[min(key[0], len(cfgs) - 1)]["modulation"]
    if first["modulation"] != wf.MOD_CODE[modulation]:
        errors.append(f"symbol {key}: modulation {first['modulation']}, transmitted {modulation}")
    q = wf.BITS_PER_BIN[wf.MODULATIONS[first["modulation"]]]
    total = wf.data_bins(key[1]).size * q
    expected_beats = -(-total // 8)
    if len(beats) != expected_beats:
        errors.append(f"symbol {key}: {len(beats)} beats, expected {expected_beats}")
    llrs = []
    for n, (beat, u) in enumerate(zip(beats, users)):
        want = min(8, total - 8 * n) if n < expected_beats else 0
        if u["count"] != want:
            errors.append(f"symbol {key} beat {n}: count {u['count']}, expected {want}")
        values = files.unpack_llrs(beat[1])
        if any(v == -32 for v in values):
            errors.append(f"symbol {key} beat {n}: code -32")
        if any(v != 0 for v in values[u["count"]:]):
            errors.append(f"symbol {key} beat {n}: unused LLR slots not zero")
        llrs += values[:u["count"]]
    if len(llrs) != total:
        return None, None, errors
    return key, np.array(llrs).reshape(-1, q), errors


# LLR COMPARISON
def compare_llr(dut, ref_by_key, bits):
    return llr_figures(llr_rows(dut, ref_by_key, bits))


def llr_rows(dut, ref_by_key, bits):
    rows = []
    for key, codes in sorted(dut.items()):
        ref = ref_by_key.get(key)
        if ref is None or ref.codes.shape != codes.shape:
            continue
        q = codes.shape[1]
        sent = bits[key[1], key[2] - 1, : codes.shape[0], :q]
        rows.append((codes.ravel(), ref.codes.ravel(), sent.ravel()))
    return rows


def llr_figures(rows):
    if not rows:
        return None
    dut_all = np.concatenate([r[0] for r in rows])
    ref_all = np.concatenate([r[1] for r in rows])
    sent = np.concatenate([r[2] for r in rows])
    strong = np.abs(ref_all) >= SIGN_MIN_MAGNITUDE
    agree = np.mean(np.sign(dut_all[strong]) == np.sign(ref_all[strong])) if np.any(strong) else 1.0
    return dict(symbols=len(rows), llrs=int(dut_all.size), strong=int(np.sum(strong)),
                sign_agreement=float(agree), mean_abs_diff=float(np.mean(np.abs(dut_all - ref_all))),
                max_abs_diff=int(np.max(np.abs(dut_all - ref_all))),
                ber_dut=float(np.mean((dut_all < 0) != (sent == 1))),
                ber_ref=float(np.mean((ref_all < 0) != (sent == 1))))


# EVM
def compare_evm(obs, ref_by_key, grid, piece_of=lambda cycle, frame, symbol: np.zeros(np.size(cycle), int)):
    err_dut = err_ref = power = 0.0
    symbols = 0
    missing = 0
    # every row takes the piece of its symbol's first traced bin
    order = obs["frame"] * wf.SYMS_PER_FRAME + obs["symbol"]
    starts = np.r_[0, np.flatnonzero(np.diff(order)) + 1]
    piece = np.repeat(piece_of(obs["cycle"][starts], obs["frame"][starts], obs["symbol"][starts]),
                      np.diff(np.r_[starts, order.size]))
    # rows of each (piece, frame, symbol) in key order, each group in record order
    combined = (piece.astype(np.int64) * (1 << 16) + obs["frame"]) * wf.SYMS_PER_FRAME + obs["symbol"]
    rows = np.argsort(combined, kind="stable")
    bounds = np.r_[0, np.flatnonzero(np.diff(combined[rows])) + 1, rows.size]
    for first, end in zip(bounds[:-1], bounds[1:]):
        sel = rows[first:end]
        key = (int(piece[sel[0]]), int(obs["frame"][sel[0]]), int(obs["symbol"][sel[0]]))
        ref = ref_by_key.get(key)
        if ref is None:
            missing += 1
            continue
        bins = obs["bin"][sel]
        a = wf.active_of_bin(bins)
        index = bin_index(ref.bins, bins)
        if np.any(index < 0) or np.any(a < 0):
            missing += 1
            continue
        d = grid[key[1], key[2], a]
        err_dut += np.sum(np.abs(obs["x"][sel] - d) ** 2)
        err_ref += np.sum(np.abs(ref.x[index] - d) ** 2)
        power += np.sum(np.abs(d) ** 2)
        symbols += 1
    if symbols == 0:
        return None
    return evm_figures(dict(symbols=symbols, unmatched_symbols=missing, err_dut=err_dut, err_ref=err_ref, power=power))


def bin_index(ref_bins, bins):
    """Position of each bin in ref_bins (the last one where a bin repeats), -1 where it is absent."""
    ref_bins = np.asarray(ref_bins, dtype=np.int64)
    if ref_bins.size == 0:
        return np.full(np.size(bins), -1)
    order = np.argsort(ref_bins, kind="stable")
    ordered = ref_bins[order]
    last = np.searchsorted(ordered, bins, side="right") - 1
    found = (last >= 0) & (ordered[np.maximum(last, 0)] == bins)
    return np.where(found, order[np.maximum(last, 0)], -1)


def evm_figures(sums):
    err_dut, err_ref, power = sums["err_dut"], sums["err_ref"], sums["power"]
    return dict(sums, evm_dut_db=db(err_dut / power), evm_ref_db=db(err_ref / power),
                difference_db=db(err_dut / power) - db(err_ref / power))


# TIMING AND WINDOW
def true_arrival(truth, carrier_hz):
    """RX time (samples) of TX sample m through the first path, linear between frames."""
    frames = sorted(truth)
    m = np.array([f * wf.FRAME_LEN for f in frames], dtype=float)
    t = np.array([truth[f]["arrival_t"] / ephem.T_ONE for f in frames])
    if len(frames) == 1:
        rate = 1.0 - truth[frames[0]]["doppler_hz"] / carrier_hz
        return lambda x: t[0] + (np.asarray(x, dtype=float) - m[0]) * rate
    slope_first = (t[1] - t[0]) / (m[1] - m[0])
    slope_last = (t[-1] - t[-2]) / (m[-1] - m[-2])

    def arrival(x):
        x = np.asarray(x, dtype=float)
        inside = np.interp(x, m, t)
        inside = np.where(x < m[0], t[0] + (x - m[0]) * slope_first, inside)
        return np.where(x > m[-1], t[-1] + (x - m[-1]) * slope_last, inside)

    return arrival


def window_figures(results, truth, cfg):
    """Per frame: mean window offset into the prefix, worst path margin, the model's window error.

    The window error is how far the model's window start lies from B
    samples before the first path.
    """
    if not truth:
        return []
    lo, hi = tap_offsets(cfg)
    backoff = int(cfg["backoff"])
    arrival = true_arrival(truth, CARRIER_HZ.get(cfg.get("carrier", "ka"), 20e9))
    rows = {}
    for r in results:
        if r.frame not in truth:
            continue
        symbol_start = arrival(r.frame * wf.FRAME_LEN + r.symbol * wf.SYM_LEN)
        offset = r.window_start - symbol_start
        rows.setdefault(r.frame, []).append((offset, offset - (wf.CP_LEN - backoff)))
    out = []
    for f, items in sorted(rows.items()):
        offset = np.array([o for o, _ in items])
        error = np.array([e for _, e in items])
        margin = min(np.min(offset - hi), np.min(wf.CP_LEN + lo - offset))
        out.append(dict(frame=f, window_offset=float(np.mean(offset)), margin=float(margin),
                        model_window_error=float(np.mean(error)),
                        model_window_error_rms=float(np.sqrt(np.mean(error ** 2)))))
    return out


def residual_cfo_hz(results):
    values = []
    for a, b in zip(results[:-1], results[1:]):
        if a.frame == b.frame and b.symbol == a.symbol + 1:
            step = np.angle(np.exp(1j * (b.phi - a.phi)))
            values.append(step / (2 * np.pi * wf.SYM_LEN) * SAMPLE_RATE)
    return float(np.sqrt(np.mean(np.square(values)))) if values else None


# ACQUISITION
def acquisition_attempts(run):
    """Block attempts as dicts (cycle, ok, frame, cfo, timing, preamble_t), from acq.txt or the events."""
    table = files.read_acq(run / "acq.txt")
    if table is not None:
        return [dict(cycle=int(c), frame=int(f), ok=bool(int(o)), cfo=targets.signed(v, 32),
                     timing=targets.signed(t, 32), preamble_t=int(p))
                for c, f, o, v, t, p in zip(table["cycle"], table["frame"], table["ok"], table["cfo"],
                                            table["timing"], table["preamble_t"])], "acq.txt"
    events = files.read_evq(run / "evq.txt", chain_of(run))
    if events is None:
        return None, None
    out = []
    for c, code, t, data in zip(events["cycle"], events["code"], events["t"], events["data"]):
        if int(code) == EV_ACQ_DONE:
            out.append(dict(cycle=int(c), event_t=int(t), ok=True, frame=None, cfo=None,
                            timing=targets.signed(data, 32), preamble_t=None))
        elif int(code) == EV_ACQ_FAIL:
            out.append(dict(cycle=int(c), event_t=int(t), ok=False, frame=int(data) & 0xFFFF, cfo=None,
                            timing=None, preamble_t=None))
    return out, "evq.txt"


def check_acq(run, cfg, status, meta, truth):
    attempts, source = acquisition_attempts(run)
    failures = []
    figures = dict(source=source)
    if attempts is None:
        return None, ["acq: neither acq.txt nor evq.txt"]
    figures["attempts"] = len(attempts)
    figures["successes"] = sum(a["ok"] for a in attempts)
    loop = files.read_loop(run / "loop.txt")

    # expected outcomes in event order
    sequence = cfg.get("acq_sequence", "none")
    if sequence != "none":
        expected = [(item.split(":") + [None])[:2] for item in config.as_list(sequence)]
        seen = [("ok" if a["ok"] else "fail", a["frame"]) for a in attempts]
        figures["sequence"] = [f"{o}:{f}" for o, f in seen]
        if len(seen) < len(expected):
            failures.append(f"acq: {len(seen)} attempts, {len(expected)} expected")
        for n, (outcome, frame) in enumerate(expected[:len(seen)]):
            got_outcome, got_frame = seen[n]
            if got_outcome != outcome or (None not in (got_frame, frame) and got_frame != int(frame)):
                failures.append(f"acq: attempt {n} is {got_outcome}:{got_frame}, expected {outcome}:{frame}")
                break
    successes = cfg.get("expect_acq_success", "none")
    if successes != "none":
        lo, hi = (int(v) for v in (successes.split(":") * 2)[:2])
        count = status.get("ACQ_SUCCESS_COUNT")
        figures["success_count"] = count
        if count is None:
            failures.append("acq: no ACQ_SUCCESS_COUNT in status.txt")
        elif not lo <= count <= hi:
            failures.append(f"acq: ACQ_SUCCESS_COUNT {count} outside {lo}..{hi}")
        if not lo <= figures["successes"] <= hi:
            failures.append(f"acq: {figures['successes']} successful attempts logged, expected {lo}..{hi}")
    bounds = cfg.get("expect_acq_fail", "none")
    if bounds != "none":
        lo, hi = (int(v) for v in (bounds.split(":") * 2)[:2])
        count = status.get("ACQ_FAIL_COUNT")
        figures["fail_count"] = count
        if count is None:
            failures.append("acq: no ACQ_FAIL_COUNT in status.txt")
        elif not lo <= count <= hi:
            failures.append(f"acq: ACQ_FAIL_COUNT {count} outside {lo}..{hi}")
        if count is not None and source == "acq.txt" and count != sum(not a["ok"] for a in attempts):
            failures.append(f"acq: ACQ_FAIL_COUNT {count} against {sum(not a['ok'] for a in attempts)} failed attempts")

    # every success against the channel truth and the model's own attempt
    rows = []
    poll_t = None if loop is None else np.array([int(t) for t in loop["eph_t"]], dtype=float)
    for a in attempts:
        if not a["ok"]:
            continue
        row = dict(cycle=a["cycle"], timing=a["timing"] / 65536.0)
        model = [m for m in meta.get("attempts", []) if a["preamble_t"] is not None and
                 abs(m["slot_t"] - a["preamble_t"] / 65536.0) < wf.SYM_LEN]

        # the block's loop corrections in the last poll before the preamble, ahead of the result's update
        poll = None
        if loop is not None and a["preamble_t"] is not None:
            poll = max(np.searchsorted(poll_t, float(a["preamble_t"])) - 1, 0)
        elif loop is not None:
            poll = max(np.searchsorted(loop["cycle"].astype(np.int64), a["cycle"] - ACQ_RESULT_CYCLES) - 1, 0)

        # A switch abandons an attempt, so a result belongs to the part in which it comes. The switch resets
        # the loops and, after a re-anchor, a preamble can be predicted to start before it, so the corrections
        # are those of the part's first poll when the last poll before the preamble precedes the switch.
        parts = [p for p in meta.get("pieces", []) if p["first"] <= a["cycle"]]
        mark = parts[-1]["mark"] if parts else None
        if poll is not None and mark is not None and loop["cycle"][poll] <= mark:
            after = np.flatnonzero((loop["cycle"] > mark) & (loop["cycle"] < a["cycle"]))
            poll = int(after[0]) if after.size else poll
        block_delay = 0.0 if poll is None else targets.signed(loop["tl_corr"][poll]) / 2.0 ** 40
        block_freq = 0.0 if poll is None else targets.signed(loop["fl_corr"][poll]) / 2.0 ** 48

        # Each side's result is relative to its own held corrections, so both
        # are compared as absolute arrival and frequency. The model's
        # prediction less its own loop delay is the ephemeris mapping.
        predicted = model[0]["slot_t"] - model[0]["loop_delay"] + block_delay if model else None
        if a["preamble_t"] is not None and predicted is not None:
            row["preamble_t_error"] = a["preamble_t"] / 65536.0 - predicted
        if predicted is None and a["preamble_t"] is not None:
            predicted = a["preamble_t"] / 65536.0
        sat = model[0]["sat"] if model else (parts[-1].get("sat") if parts else None)
        sat_truth = truth if sat is None else files.read_truth(run / "truth.txt", sat)
        if predicted is not None and sat_truth:
            arrival = predicted + row["timing"]
            frame = min(sat_truth, key=lambda f: abs(sat_truth[f]["arrival_t"] / 65536.0 - predicted))
            row["frame"] = frame
            row["truth_error"] = arrival - sat_truth[frame]["arrival_t"] / 65536.0
            if abs(row["truth_error"]) > targets.ACQ_TIMING_TRUTH:
                failures.append(f"acq: success at cycle {a['cycle']} is {row['truth_error']:.2f} samples from the "
                                "true arrival")
        if a["cfo"] is not None and poll is not None:
            row["cfo_hz"] = a["cfo"] * 2.0 ** -40 * SAMPLE_RATE
            row["cfo_truth_error_hz"] = row["cfo_hz"] - float(targets.residual_hz(loop)[poll])
            if abs(row["cfo_truth_error_hz"]) > targets.ACQ_CFO_TRUTH_HZ:
                failures.append(f"acq: CFO at cycle {a['cycle']} is {row['cfo_truth_error_hz']:.0f} Hz off")
        if model:
            m = model[0]
            row["model_timing"] = m["timing"]
            row["model_cfo_hz"] = m["cfo"] * SAMPLE_RATE
            timing_difference = (block_delay + row["timing"]) - (m["loop_delay"] + m["timing"])
            if abs(timing_difference) > targets.ACQ_TIMING_MODEL:
                failures.append(f"acq: arrival found at cycle {a['cycle']} is {timing_difference:.2f} samples from "
                                "the model's")
            if "cfo_hz" in row:
                cfo_difference = row["cfo_hz"] + block_freq * SAMPLE_RATE - (m["cfo"] + m["loop_freq"]) * SAMPLE_RATE
                if abs(cfo_difference) > targets.ACQ_CFO_MODEL_HZ:
                    failures.append(f"acq: frequency found at cycle {a['cycle']} is {cfo_difference:.0f} Hz from "
                                    "the model's")
        rows.append(row)
    figures["successes_checked"] = rows

    # model decisions where the margins are clear
    model = meta.get("attempts", [])
    figures["model_attempts"] = model
    acq_cfg = acq_config(cfg)
    for m in model:
        block = [a for a in attempts if a["frame"] == m["frame"]]
        clear_ok = (m["ac_metric"] >= acq_cfg.ac_threshold + 0.15 and
                    m["peak_over_mean"] >= targets.ACQ_CLEAR_MARGIN * acq_cfg.peak_threshold and
                    m["agree_margin"] >= acq_cfg.agree_tol / 2)
        clear_fail = (m["ac_metric"] < acq_cfg.ac_threshold - 0.15 or
                      m["peak_over_mean"] < acq_cfg.peak_threshold / targets.ACQ_CLEAR_MARGIN or
                      m["agree_margin"] < -2 * acq_cfg.agree_tol)
        if block and clear_ok and not block[0]["ok"]:
            failures.append(f"acq: frame {m['frame']} failed where the model acquires with margin")
        if block and clear_fail and block[0]["ok"]:
            failures.append(f"acq: frame {m['frame']} acquired where the model fails with margin")
    if not attempts and "none" == sequence == bounds == successes:
        failures.append("acq: no acquisition attempt and no expected outcome")
    return figures, failures


def check_preamble_t(acq_figures):
    """RS_PREAMBLE_T of every successful attempt against the model's predicted arrival of that preamble."""
    if acq_figures is None:
        return None, ["preamble_t: no acquisition attempt"]
    errors = [r["preamble_t_error"] for r in acq_figures["successes_checked"] if "preamble_t_error" in r]
    if not errors:
        return None, ["preamble_t: no successful attempt with RS_PREAMBLE_T and a model attempt"]
    figures = dict(attempts=len(errors), largest=float(max(errors, key=abs)))
    failures = [f"preamble_t: RS_PREAMBLE_T {e:.2f} samples from the predicted arrival"
                for e in errors if abs(e) > targets.PREAMBLE_T_ERROR]
    return figures, failures


# RESAMPLER SKIPS
def check_boundary_skip(run):
    """A resampler skip between sample 4607 of one symbol and sample 0 of the next while the mode is TRACK."""
    win = files.read_win(run / "win.txt")
    path = run / "skips.txt"
    if win is None or not path.exists():
        return None, ["boundary: no win.txt or skips.txt"]
    modes = {(int(f), int(s)): int(m) for f, s, m in zip(win["frame"], win["symbol"], win["mode"])}
    rows = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 5:
            return None, [f"boundary: unparsed line '{line}' in skips.txt"]
        cycle, kind, frame, symbol, sample = fields[0], fields[1], int(fields[2]), int(fields[3]), int(fields[4])
        if kind == "skip" and sample == 0:
            previous = (frame, symbol - 1) if symbol else (frame - 1, wf.SYMS_PER_FRAME - 1)
            rows.append(dict(cycle=int(cycle), frame=frame, symbol=symbol, mode=modes.get((frame, symbol)),
                             previous_mode=modes.get(previous)))
    tracked = [r for r in rows if r["mode"] == targets.MODE_TRACK and r["previous_mode"] == targets.MODE_TRACK]
    failures = [] if tracked else ["boundary: no resampler skip on a symbol boundary in TRACK"]
    return dict(boundary_skips=rows, in_track=len(tracked)), failures


# SWITCHES
def check_switch(run, cfg, meta, dut, ref_by_key, bits, serving=None):
    """serving (two-chain build): (piece, frame) -> whether the chain serves that frame, and whether the
    chain is in TRACK when its first data symbol reaches the selector. A chain that does not serve the
    second full frame after its switch must be in TRACK there instead of delivering it."""
    switches = switch_events(run)
    if switches is None:
        return None, ["switch: no sw.txt"]
    records = files.read_switch(run / "sw.txt", chain_of(run))
    failures = []
    rows = []
    table = files.read_slot_times(run / "slot_t.txt")
    applied = [a for a in switches["arms"] if a["expect"] == "apply"]
    if not applied:
        failures.append("switch: no switch expected to apply")
    for arm in switches["arms"]:
        marks = [m for m in switches["marks"] if m["arm"] is arm]
        if arm["expect"] != "apply":
            if marks:
                failures.append(f"switch {arm['index']} ({arm['expect']}) was applied at cycle {marks[0]['cycle']}")
            continue
        if len(marks) != 1:
            failures.append(f"switch {arm['index']}: {len(marks)} marks")
            continue
        mark = marks[0]

        # first slot with T >= SW_TIME
        times = slot_times(table, 0, mark["cycle"] + 64) * 65536.0
        due = int(np.argmax(times >= arm["sw_time"]))
        row = dict(index=arm["index"], kind=arm["kind"], sw_time=arm["sw_time"], mark_cycle=mark["cycle"],
                   due_cycle=due, mark_error_samples=(mark["slot_t"] - arm["sw_time"]) / 65536.0)
        if mark["cycle"] != due:
            failures.append(f"switch {arm['index']}: applied on cycle {mark['cycle']}, due on {due}")

        # the ephemeris stream takes the new segment exactly on the flagged slot
        piece = next((p for p in meta["pieces"] if p["mark"] == mark["cycle"]), None)
        eph_row = next((f for kind, f in records if kind == "eph" and abs(int(f[0]) - mark["cycle"]) < 64), None)
        if piece is not None and piece["id"] - 1 in meta.get("_ephemeris", {}):
            old_eph, new_eph = meta["_ephemeris"][piece["id"] - 1], meta["_ephemeris"][piece["id"]]
            t = float(mark["slot_t"])
            expected = [old_eph.fcw(t - 65536.0), new_eph.fcw(t), old_eph.delay(t - 65536.0), new_eph.delay(t)]
            if eph_row is None:
                failures.append(f"switch {arm['index']}: no eph record at the mark")
            else:
                seen = [targets.signed(v) for v in eph_row[1:5]]
                fcw_error = [(seen[n] / 2.0 ** 48 - expected[n]) * SAMPLE_RATE for n in (0, 1)]
                delay_error = [seen[n] / 2.0 ** 40 - expected[n] for n in (2, 3)]
                row.update(fcw_error_hz=fcw_error, delay_error_samples=delay_error)
                if max(abs(e) for e in fcw_error) > SWITCH_FCW_HZ or \
                        max(abs(e) for e in delay_error) > SWITCH_DELAY_SAMPLES:
                    failures.append(f"switch {arm['index']}: ephemeris around the flagged slot is not the old "
                                    f"segment then the new one (FCW {fcw_error[0]:.1f}, {fcw_error[1]:.1f} Hz, delay "
                                    f"{delay_error[0]:.4f}, {delay_error[1]:.4f} samples)")

        # no LLRs of a frame that straddles it or comes before it, every symbol of the second full frame, all
        # like the model
        if piece is None or piece.get("first_full_frame") is None:
            failures.append(f"switch {arm['index']}: no full frame after it")
            rows.append(row)
            continue
        first_full = piece["first_full_frame"]
        second_full = first_full + 1
        mine = {k: v for k, v in dut.items() if k[0] == piece["id"]}
        early = sorted(k for k in mine if k[1] < first_full)
        wanted = [(piece["id"], second_full, s) for s in range(1, wf.SYMS_PER_FRAME)]
        missing = [k for k in wanted if k not in mine]
        row.update(first_full_frame=first_full, early_symbols=len(early), second_frame_missing=len(missing))
        if early:
            failures.append(f"switch {arm['index']}: {len(early)} symbols delivered from before the first full "
                            f"frame {first_full}")
        serves, in_track = (True, None) if serving is None else serving(piece["id"], second_full)
        if not serves:
            row.update(serving=False, track_at_second_frame=in_track)
            if not in_track:
                failures.append(f"switch {arm['index']}: the chain, which does not serve frame {second_full}, is "
                                "not in TRACK at its first data symbol")
            rows.append(row)
            continue
        if missing:
            failures.append(f"switch {arm['index']}: {len(missing)} symbols of frame {second_full} not delivered")
        llr = compare_llr({k: mine[k] for k in wanted if k in mine}, ref_by_key, bits)
        row["second_frame_llr"] = llr
        if llr is None:
            failures.append(f"switch {arm['index']}: no symbol of frame {second_full} to compare")
        elif llr["sign_agreement"] < SIGN_AGREEMENT or llr["mean_abs_diff"] > MEAN_ABS_DIFF:
            failures.append(f"switch {arm['index']}: frame {second_full} LLRs differ from the model "
                            f"(sign {llr['sign_agreement']:.4f}, mean {llr['mean_abs_diff']:.2f})")
        rows.append(row)
    return dict(switches=rows), failures


def tap_ranges(cfg, switches, table):
    """Tap spread around the first path per channel state, and the state of a cycle."""
    ranges = [tap_offsets(cfg)]
    changes = []
    for change in (switches or {}).get("channel", []):
        t = slot_times(table, 0, change["cycle"] + 1)[-1] * 65536.0
        arms = [a for a in switches["arms"] if a["sw_time"] <= t + 65536]
        kind = max(arms, key=lambda a: a["sw_time"])["kind"] if arms else "beam"
        if kind == "sat":
            ranges.append(tap_offsets(dict(cfg, sat2_taps=cfg.get("sat2_taps", cfg.get("taps", "0:0:0"))), "sat2_taps"))
        else:
            ranges.append(tap_offsets(cfg, "beam_taps", "0:0:90,30:-6:200"))
        changes.append(change["cycle"])
    changes = np.array(changes, dtype=np.int64)

    def state(cycle):
        return int(np.searchsorted(changes, cycle, side="right"))

    return ranges, state


def split_check(name):
    """A check name and its chain: X runs on chain 0, X_1 on chain 1."""
    base, _, suffix = name.rpartition("_")
    if base and suffix.isdigit():
        return base, int(suffix)
    return name, 0


def chain_context(base, cfg, chain, sync, interp, receive=True):
    """The reference receiver of one chain on that chain's records, with what its checks read."""
    run = ChainDir(base, chain)
    view = config.chain_view(cfg, chain)
    truth = files.read_truth(run / "truth.txt")
    results, meta = run_reference(run, view, truth, sync, interp, receive)
    return dict(chain=chain, run=run, cfg=view, cfgs=frame_configs(view), truth=truth,
                status=files.read_pairs(run / "status.txt"), bits=np.load(run / "tx_bits.npz")["bits"],
                grid=np.load(run / "tx_syms.npz")["grid"], results=results, meta=meta,
                ref_by_key={(r.piece, r.frame, r.symbol): r for r in results}, piece_of=piece_finder(meta),
                settle=int(view.get("settle_symbols", "256")))


def chain_check(name, ctx, report, dut):
    """One release-1.0 check on one chain's records: (figures, failures)."""
    run, cfg, meta, results = ctx["run"], ctx["cfg"], ctx["meta"], ctx["results"]
    settle = ctx["settle"]
    if name == "window":
        rows = window_figures([r for r in results if r.piece == 0], ctx["truth"], cfg)
        failures = [] if rows else ["window: no frame with truth"]
        failures += [f"window: frame {row['frame']} leaves the prefix by {-row['margin']:.2f}"
                     for row in rows if row["margin"] < 0]
        return rows, failures
    loop = files.read_loop(run / "loop.txt")
    if loop is not None:
        loop["end_t"] = files.transmission_end_t(run / "truth.txt")
    met = files.read_met(run / "met.txt")
    truth, status = ctx["truth"], ctx["status"]
    if name == "cfo":
        return targets.check_cfo(loop, settle)
    if name == "arrival":
        return targets.check_arrival(met, loop, settle, meta["frame_arrivals"], cfg.get("arrival_rms") == "pooled")
    if name == "prefix":
        return targets.check_prefix(files.read_win(run / "win.txt"),
                                    *tap_ranges(cfg, switch_events(run), files.read_slot_times(run / "slot_t.txt")))
    if name == "metrics":
        return targets.check_metrics(met, loop, settle, results, config.snr_db(cfg), meta["frame_arrivals"])
    if name == "acq":
        return check_acq(run, cfg, status, meta, truth)
    if name == "preamble_t":
        key = "acq" if ctx["chain"] == 0 else f"acq_{ctx['chain']}"
        return check_preamble_t(report.get(key) or check_acq(run, cfg, status, meta, truth)[0])
    if name == "switch":
        serving = None if config.chains(cfg) == 1 else check_select.serving_view(run, ctx)
        return check_switch(run, cfg, meta, dut, ctx["ref_by_key"], ctx["bits"], serving)
    if name == "profile":
        return targets.check_profile(met, loop, settle, meta["frame_results"],
                                     config.as_list(cfg.get("expect_no_arrival", ""), int),
                                     config.as_list(cfg.get("expect_outside", ""), int))
    if name == "holdover":
        return targets.check_holdover(loop, status, meta["losses"], cfg.get("expect_lol"))
    if name == "boundary":
        return check_boundary_skip(run)
    raise SystemExit(f"unknown check {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run")
    parser.add_argument("--checks", default=None)
    parser.add_argument("--sync", choices=("ephem", "truth", "loops"), default="ephem")
    parser.add_argument("--interp", choices=("ideal", "farrow"), default="ideal")
    args = parser.parse_args()
    run = pathlib.Path(args.run)

    cfg = config.with_defaults(config.read(run / "case.cfg"))
    chains = config.chains(cfg)
    defaults = DEFAULT_CHECKS if chains == 1 else DEFAULT_CHECKS + check_select.CHECKS[:2]
    chosen = args.checks if args.checks is not None else cfg.get("checks", ",".join(defaults))
    checks = [c for c in chosen.split(",") if c]
    for c in checks:
        name, chain = split_check(c)
        if name not in CHECKS + check_select.CHECKS or chain >= chains or (chain and name in BOTH_CHAINS):
            raise SystemExit(f"unknown check {c}")

    # reference of every chain that a check needs; the selector checks and the loop-file checks need the
    # mappings only, unless the loops move them
    wanted = {0} if chains == 1 else set()
    receive = {c: args.sync == "loops" for c in range(chains)}
    for c in checks:
        name, chain = split_check(c)
        mine = set(range(chains)) if name in BOTH_CHAINS + check_select.CHECKS else {chain}
        wanted |= mine
        for m in mine:
            receive[m] |= name in NEEDS_RECEIVER
    contexts = {c: chain_context(run, cfg, c, args.sync, args.interp, receive[c]) for c in sorted(wanted)}
    failures = []
    report = dict(sync=args.sync, interpolator=args.interp, checks=checks)
    for c, ctx in contexts.items():
        results = ctx["results"]
        ref = dict(ctx["meta"], symbols=len(results))
        if results:
            ref["snr_db"] = db(np.mean([r.ppow for r in results]) / np.mean([r.nvar for r in results]))
            ref["residual_cfo_hz_rms"] = residual_cfo_hz(results)
        report["reference" if c == 0 else f"reference_{c}"] = ref
        mine = {split_check(x)[0] for x in checks if split_check(x)[1] == c or split_check(x)[0] in BOTH_CHAINS}
        if not results and {"llr", "evm", "window", "metrics", "switch"} & mine:
            failures.append("reference: no symbol could be received" + (f" on chain {c}" if c else ""))

    # LLR packets of each chain
    duts = {c: {} for c in contexts}
    beats = files.read_llr(run / "llr.txt")
    if {"framing", "llr", "switch"} & {split_check(x)[0] for x in checks}:
        framing = {}
        for c, ctx in contexts.items():
            mine = beats if chains == 1 else [b for b in beats if (b[2] >> 29) & 1 == c]
            duts[c], errors, drops, warnings = check_framing(mine, ctx["cfgs"], ctx["status"], ctx["piece_of"],
                                                             None if chains == 1 else c)
            framing[c] = dict(symbols=len(duts[c]), drop_flags=drops, errors=errors[:20], error_count=len(errors),
                              warnings=warnings)
        report["framing"] = framing[0] if chains == 1 else {f"chain{c}": f for c, f in framing.items()}
        if "framing" in checks:
            for c, f in framing.items():
                if f["errors"]:
                    where = "" if chains == 1 else f" on chain {c}"
                    failures.append(f"framing: {f['error_count']} errors{where}, first: {f['errors'][0]}")
            if not any(duts.values()):
                failures.append("framing: no LLR symbol delivered")
        if "llr" in checks:
            rows = []
            for c, ctx in contexts.items():
                mine = llr_rows(duts[c], ctx["ref_by_key"], ctx["bits"])
                if chains == 2:
                    report[f"llr_chain{c}"] = llr_figures(mine)
                rows += mine
            llr = llr_figures(rows)
            report["llr"] = llr
            if llr is None:
                failures.append("llr: no delivered symbol matches a reference symbol")
            else:
                if llr["sign_agreement"] < SIGN_AGREEMENT:
                    failures.append(f"llr: sign agreement {llr['sign_agreement']:.5f}")
                if llr["mean_abs_diff"] > MEAN_ABS_DIFF:
                    failures.append(f"llr: mean |diff| {llr['mean_abs_diff']:.3f} LSB")

    if "evm" in checks:
        sums = []
        for c, ctx in contexts.items():
            obs = files.read_obs(run / "obs.txt", None if chains == 1 else c)
            if obs is not None:
                evm = compare_evm(obs, ctx["ref_by_key"], ctx["grid"], ctx["piece_of"])
                if evm is not None:
                    sums.append(evm)
        evm = None
        if sums:
            evm = evm_figures({k: sum(e[k] for e in sums) for k in ("symbols", "unmatched_symbols", "err_dut",
                                                                      "err_ref", "power")})
        report["evm"] = evm
        if evm is None:
            failures.append("evm: no traced symbol matches a reference symbol")
        elif abs(evm["difference_db"]) > EVM_MARGIN_DB:
            failures.append(f"evm: DUT {evm['evm_dut_db']:.2f} dB, model {evm['evm_ref_db']:.2f} dB")

    # release-1.0 checks of one chain, in the order of CHECKS
    for name in CHECKS:
        for c in sorted(contexts):
            key = name if c == 0 else f"{name}_{c}"
            if key not in checks or name in BOTH_CHAINS:
                continue
            figures, errors = chain_check(name, contexts[c], report, duts[c])
            if name == "window" and figures:
                errs = np.array([r["model_window_error_rms"] for r in figures])
                report["timing" if c == 0 else f"timing_{c}"] = dict(
                    model_window_error_rms=float(np.sqrt(np.mean(errs ** 2))))
            report[key] = figures
            failures += [e if c == 0 else f"chain {c} {e}" for e in errors]

    # output selection
    selected = [c for c in check_select.CHECKS if c in checks]
    if selected:
        figures, errors = check_select.run_checks(selected, run, cfg, contexts, beats)
        report.update(figures)
        failures += errors

    for c, ctx in contexts.items():
        meta = ctx["meta"]
        suffix = "" if c == 0 else f"_{c}"
        if meta.get("steps"):
            report["model_steps" + suffix] = meta["steps"]
        loop = files.read_loop(ctx["run"] / "loop.txt")
        if args.sync == "loops" and loop is not None and meta["loop_trace"]:
            report["model_loops" + suffix] = model_loop_figures(meta, loop, ctx["settle"])
        ref = report["reference" + suffix]
        for hidden in ("_mappers", "_loop_mappers"):
            ref.pop(hidden, None)

    report["failures"] = failures
    (run / "report.json").write_text(json.dumps(report, indent=2, default=str) + "\n")
    for line in failures:
        print("FAIL", line)
    print(json.dumps({k: v for k, v in report.items() if k not in ("window", "reference", "reference_1")},
                     indent=1, default=str)[:4000])
    sys.exit(1 if failures else 0)


def model_loop_figures(meta, loop, settle):
    """The model's own residual CFO and delay error at the block's poll times, TRACK polls past settling."""
    trace = meta["loop_trace"]
    at = np.array([t["slot_t"] for t in trace])
    freq = np.array([t["freq"] for t in trace])
    delay = np.array([t["delay"] for t in trace])
    mask = targets.settled_track(loop, settle)
    poll_t = np.array([int(t) for t in loop["eph_t"]], dtype=float) / 65536.0
    index = np.searchsorted(at, poll_t, side="right") - 1
    use = mask & (index >= 0)
    if not np.any(use):
        return None
    eph = np.array([targets.signed(v) for v in loop["eph_fcw"]], dtype=float) / 2.0 ** 48
    residual = loop["truth_hz"][use] - (eph[use] + freq[index[use]]) * SAMPLE_RATE
    eph_delay = np.array([targets.signed(v) for v in loop["eph_delay"]], dtype=float) / 2.0 ** 40
    timing = eph_delay[use] + delay[index[use]] - loop["truth_delay"][use]
    return dict(polls=int(use.sum()), cfo_rms_hz=targets.rms(residual), arrival_rms=targets.rms(timing))


if __name__ == "__main__":
    main()
