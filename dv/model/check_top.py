#!/usr/bin/env python3
import argparse
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from cupref import config, ephem, files, frontend, rx  # noqa: E402
from cupref import waveform as wf  # noqa: E402

SAMPLE_RATE = 400e6
CARRIER_HZ = {"ka": 20e9, "ku": 12e9}
CHECKS = ("framing", "llr", "evm", "window")

# LIMITS
SIGN_MIN_MAGNITUDE = 4
SIGN_AGREEMENT = 0.999
MEAN_ABS_DIFF = 1.0
EVM_MARGIN_DB = 0.5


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


def tap_offsets(cfg):
    """Tap delays relative to the power centroid, from 'taps delay:gain_db:phase_deg,...'."""
    spec = cfg.get("taps", "0:0:0")
    delays, powers = [], []
    for item in spec.replace(" ", "").split(","):
        if not item:
            continue
        fields = [float(v) for v in item.split(":")] + [0.0, 0.0]
        delays.append(fields[0])
        powers.append(10.0 ** (fields[1] / 10.0))
    delays, powers = np.array(delays), np.array(powers)
    centroid = np.sum(delays * powers) / np.sum(powers)
    return delays.min() - centroid, delays.max() - centroid


def db(value):
    return 10.0 * math.log10(value) if value > 0 else -math.inf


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


def run_reference(run, cfg, truth, sync, interpolator="ideal"):
    first_cycle, slots = files.read_input(run / "in.txt")
    regs = files.read_regs(run / "regs.txt")
    segments = ephem.read_eph(run / "eph.txt").segments
    if not segments:
        raise SystemExit("no ephemeris segment in eph.txt")
    results = []
    meta = dict(first_cycle=first_cycle, cycles=int(slots.size), epochs=[])
    for first, end in files.epochs(regs, first_cycle + slots.size):
        mine = [ephem.Segment(s.start, s.doppler, s.delay, s.arm_t - first * ephem.T_ONE)
                for s in segments
                if (first == 0 or s.arm_t >= first * ephem.T_ONE) and s.arm_t < end * ephem.T_ONE]
        eph = ephem.Ephemeris(mine)
        tx_epoch = epoch_tx_epoch(regs, first, end, float(cfg["tx_epoch"]))
        record = slots[max(first - first_cycle, 0):end - first_cycle]
        t0 = float(max(first_cycle - first, 0))
        meta["epochs"].append(dict(first=first, end=end, tx_epoch=tx_epoch,
                                   segments=len(eph.segments), rejected=len(eph.rejected)))
        if eph.segments:
            epoch_results = run_epoch(record, t0, tx_epoch, eph, cfg, truth if first == 0 else {},
                                      sync, interpolator)
            # Window starts on the testbench's cycle line, which the truth uses
            for r in epoch_results:
                r.window_start += first
            results += epoch_results
    return results, meta


def run_epoch(slots, t0, tx_epoch, eph, cfg, truth, sync, interpolator):
    t_one = float(ephem.T_ONE)

    def delay_fn(t):
        return eph.delay(np.asarray(t) * t_one)

    def fcw_fn(t):
        return eph.fcw(np.asarray(t) * t_one)

    extra_delay = None
    if sync == "truth" and truth:
        frames = sorted(truth)
        m_start = np.array([f * wf.FRAME_LEN for f in frames], dtype=float)
        arrival = np.array([truth[f]["arrival_t"] / t_one for f in frames])
        grid_times = t0 + np.arange(0, slots.size, 64, dtype=float)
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

    return rx.receive(slots, t0, tx_epoch, fcw_fn, delay_fn, frame_configs(cfg),
                      extra_delay=extra_delay, interpolator=interpolator)


# FRAMING
def check_framing(beats, cfgs, status):
    errors = []
    warnings = []
    beyond = 0
    symbols = {}
    current = []
    previous = None
    drops = 0
    for beat in beats:
        current.append(beat)
        if beat[3]:
            key, llrs, err = parse_symbol(current, cfgs)
            errors += err
            current = []
            if key is None:
                continue
            if key in symbols:
                errors.append(f"symbol {key} delivered twice")
            order = key[0] * wf.SYMS_PER_FRAME + key[1]
            user = files.unpack_tuser(beat[2])
            if previous is not None and order <= previous:
                errors.append(f"symbol {key} out of order")
            if user["drop"]:
                drops += 1
                expected = previous + 1 if previous is not None else None
                if expected is not None and expected % wf.SYMS_PER_FRAME == 0:
                    expected += 1
                if expected is not None and order == expected:
                    errors.append(f"symbol {key} has the drop flag without a missing symbol")
            previous = order
            if key[0] >= len(cfgs):
                beyond += 1
            else:
                symbols[key] = llrs
    if current:
        warnings.append(f"{len(current)} beats after the last TLAST, the run ended inside a packet")
    if beyond:
        warnings.append(f"{beyond} symbols of frames after the transmitted ones")
    count = status.get("LLR_DROP_COUNT")
    if count is not None and drops > count:
        errors.append(f"{drops} drop flags against a drop count of {count}")
    return symbols, errors, drops, warnings


def parse_symbol(beats, cfgs):
    errors = []
    users = [files.unpack_tuser(b[2]) for b in beats]
    first = users[0]
    key = (first["frame"], first["symbol"])
    for u in users:
        if (u["frame"], u["symbol"], u["modulation"], u["drop"]) != \
                (first["frame"], first["symbol"], first["modulation"], first["drop"]):
            errors.append(f"symbol {key}: TUSER changes inside the packet")
            break
        if u["zero"]:
            errors.append(f"symbol {key}: TUSER bits 31:29 not zero")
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
    rows = []
    for key, codes in sorted(dut.items()):
        ref = ref_by_key.get(key)
        if ref is None or ref.codes.shape != codes.shape:
            continue
        q = codes.shape[1]
        sent = bits[key[0], key[1] - 1, : codes.shape[0], :q]
        rows.append((codes.ravel(), ref.codes.ravel(), sent.ravel()))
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
def compare_evm(obs, ref_by_key, grid):
    err_dut = err_ref = power = 0.0
    symbols = 0
    missing = 0
    for key in sorted(set(zip(obs["frame"].tolist(), obs["symbol"].tolist()))):
        ref = ref_by_key.get(key)
        if ref is None:
            missing += 1
            continue
        sel = (obs["frame"] == key[0]) & (obs["symbol"] == key[1])
        bins = obs["bin"][sel]
        a = wf.active_of_bin(bins)
        lookup = {int(n): i for i, n in enumerate(ref.bins)}
        index = np.array([lookup.get(int(n), -1) for n in bins])
        if np.any(index < 0) or np.any(a < 0):
            missing += 1
            continue
        d = grid[key[0], key[1], a]
        err_dut += np.sum(np.abs(obs["x"][sel] - d) ** 2)
        err_ref += np.sum(np.abs(ref.x[index] - d) ** 2)
        power += np.sum(np.abs(d) ** 2)
        symbols += 1
    if symbols == 0:
        return None
    return dict(symbols=symbols, unmatched_symbols=missing, evm_dut_db=db(err_dut / power),
                evm_ref_db=db(err_ref / power), difference_db=db(err_dut / power) - db(err_ref / power))


# TIMING AND WINDOW
def true_arrival(truth, carrier_hz):
    """RX time (samples) of TX sample m through the power centroid, linear between frames."""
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
    """Per frame: mean window offset into the prefix, worst path margin, model arrival error."""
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
        rows.setdefault(r.frame, []).append((offset, offset - (wf.CP_LEN - backoff) + r.disc))
    out = []
    for f, items in sorted(rows.items()):
        offset = np.array([o for o, _ in items])
        error = np.array([e for _, e in items])
        margin = min(np.min(offset - hi), np.min(wf.CP_LEN + lo - offset))
        out.append(dict(frame=f, window_offset=float(np.mean(offset)), margin=float(margin),
                        model_arrival_error=float(np.mean(error)),
                        model_arrival_error_rms=float(np.sqrt(np.mean(error ** 2)))))
    return out


def residual_cfo_hz(results):
    values = []
    for a, b in zip(results[:-1], results[1:]):
        if a.frame == b.frame and b.symbol == a.symbol + 1:
            step = np.angle(np.exp(1j * (b.phi - a.phi)))
            values.append(step / (2 * np.pi * wf.SYM_LEN) * SAMPLE_RATE)
    return float(np.sqrt(np.mean(np.square(values)))) if values else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run")
    parser.add_argument("--checks", default=",".join(CHECKS))
    parser.add_argument("--sync", choices=("ephem", "truth"), default="ephem")
    parser.add_argument("--interp", choices=("ideal", "farrow"), default="ideal")
    args = parser.parse_args()
    run = pathlib.Path(args.run)
    checks = [c for c in args.checks.split(",") if c]
    for c in checks:
        if c not in CHECKS:
            raise SystemExit(f"unknown check {c}")

    cfg = config.with_defaults(config.read(run / "case.cfg"))
    cfgs = frame_configs(cfg)
    truth = files.read_truth(run / "truth.txt")
    status = files.read_pairs(run / "status.txt")
    bits = np.load(run / "tx_bits.npz")["bits"]
    grid = np.load(run / "tx_syms.npz")["grid"]

    results, meta = run_reference(run, cfg, truth, args.sync, args.interp)
    ref_by_key = {(r.frame, r.symbol): r for r in results}
    failures = []
    report = dict(sync=args.sync, interpolator=args.interp, reference=dict(meta, symbols=len(results)))
    if not results:
        failures.append("reference: no symbol could be received")

    if results:
        report["reference"]["snr_db"] = db(np.mean([r.ppow for r in results]) /
                                           np.mean([r.nvar for r in results]))
        report["reference"]["residual_cfo_hz_rms"] = residual_cfo_hz(results)

    if "framing" in checks or "llr" in checks:
        dut, errors, drops, warnings = check_framing(files.read_llr(run / "llr.txt"), cfgs, status)
        report["framing"] = dict(symbols=len(dut), drop_flags=drops, errors=errors[:20],
                                 error_count=len(errors), warnings=warnings)
        if "framing" in checks:
            if errors:
                failures.append(f"framing: {len(errors)} errors, first: {errors[0]}")
            if not dut:
                failures.append("framing: no LLR symbol delivered")
        if "llr" in checks:
            llr = compare_llr(dut, ref_by_key, bits)
            report["llr"] = llr
            if llr is None:
                failures.append("llr: no delivered symbol matches a reference symbol")
            else:
                if llr["sign_agreement"] < SIGN_AGREEMENT:
                    failures.append(f"llr: sign agreement {llr['sign_agreement']:.5f}")
                if llr["mean_abs_diff"] > MEAN_ABS_DIFF:
                    failures.append(f"llr: mean |diff| {llr['mean_abs_diff']:.3f} LSB")

    if "evm" in checks:
        obs = files.read_obs(run / "obs.txt")
        evm = compare_evm(obs, ref_by_key, grid) if obs is not None else None
        report["evm"] = evm
        if evm is None:
            failures.append("evm: no traced symbol matches a reference symbol")
        elif abs(evm["difference_db"]) > EVM_MARGIN_DB:
            failures.append(f"evm: DUT {evm['evm_dut_db']:.2f} dB, model {evm['evm_ref_db']:.2f} dB")

    if "window" in checks:
        rows = window_figures(results, truth, cfg)
        report["window"] = rows
        if not rows:
            failures.append("window: no frame with truth")
        for row in rows:
            if row["margin"] < 0:
                failures.append(f"window: frame {row['frame']} leaves the prefix by {-row['margin']:.2f}")
        if rows:
            errs = np.array([r["model_arrival_error_rms"] for r in rows])
            report["timing"] = dict(model_arrival_error_rms=float(np.sqrt(np.mean(errs ** 2))))
        if status.get("MET_FRAME", 0) >> 31:
            frame = status["MET_FRAME"] & 0xFFFF
            arrival = status.get("MET_ARRIVAL_LO", 0) | (status.get("MET_ARRIVAL_HI", 0) << 32)
            if frame in truth:
                report.setdefault("timing", {})["dut_arrival_error"] = \
                    files.to_signed(arrival - truth[frame]["arrival_t"], 64) / ephem.T_ONE
                if "MET_CFO" in status:
                    correction = files.to_signed(status["MET_CFO"], 32) * 2.0 ** -40 * SAMPLE_RATE
                    report["timing"]["dut_frequency_error_hz"] = correction - truth[frame]["doppler_hz"]

    report["failures"] = failures
    (run / "report.json").write_text(json.dumps(report, indent=2) + "\n")
    for line in failures:
        print("FAIL", line)
    print(json.dumps({k: v for k, v in report.items() if k not in ("window",)}, indent=1)[:3000])
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
