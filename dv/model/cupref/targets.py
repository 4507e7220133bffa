import numpy as np

from . import waveform as wf

SAMPLE_RATE = 400e6
T_ONE = 65536
MODE_SYNC = 2
MODE_TRACK = 3
MODE_HOLDOVER = 4
FREQ_LOCKED = 1
ARRIVAL_VALID = 1 << 8  # MET_PROFILE
OUTSIDE = 1 << 9

# LIMITS
CFO_RMS_HZ = 200.0
ARRIVAL_RMS = 1.0 / 16.0
MET_ARRIVAL_FRAME = 0.25  # samples, one frame's MET_ARRIVAL against the truth
MET_ARRIVAL_MODEL = 0.02  # samples, the same preamble and commit mapping on both sides
MET_CFO_FRAME_HZ = 600.0
MET_SNR_MODEL_DB = 0.5
MET_SNR_TRUTH_DB = 1.5
MET_EVM_MODEL_DB = 0.5
PREFIX_AGREEMENT = 0.01  # samples between the testbench's margins and ours
ACQ_TIMING_TRUTH = 2.0  # samples
ACQ_TIMING_MODEL = 0.5
ACQ_CFO_MODEL_HZ = 400.0  # the plateau point differs, and the angle of P moves along it by 250 Hz RMS at 10 dB
PREAMBLE_T_ERROR = 0.5  # samples between RS_PREAMBLE_T and the predicted arrival
ACQ_CFO_TRUTH_HZ = 1250.0  # five times the spread of the angle of P at 10 dB (250 Hz RMS)
ACQ_CLEAR_MARGIN = 2.0  # factor on a threshold for an attempt the block must decide like the model


def signed(value, width=64):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def rms(values):
    values = np.asarray(values, dtype=float)
    return float(np.sqrt(np.mean(values ** 2))) if values.size else None


def settled_track(loop, settle):
    """Mask of the polls in TRACK past the first settle polls of each stretch of TRACK.

    Polls after the end of the transmission (loop["end_t"], set by the
    checker from the truth) are left out, because the loops then track noise.
    """
    mask = np.zeros(loop["mode"].size, dtype=bool)
    count = 0
    for n, mode in enumerate(loop["mode"]):
        count = count + 1 if mode == MODE_TRACK else 0
        mask[n] = count > settle
    end = loop.get("end_t")
    if end is not None:
        mask &= np.array([int(t) < end for t in loop["eph_t"]], dtype=bool)
    return mask


# RESIDUAL CFO
def residual_hz(loop):
    total = np.array([signed(f) + signed(c) for f, c in zip(loop["eph_fcw"], loop["fl_corr"])], dtype=float)
    return loop["truth_hz"] - total * SAMPLE_RATE / 2.0 ** 48


def check_cfo(loop, settle):
    if loop is None:
        return None, ["cfo: no loop.txt"]
    mask = settled_track(loop, settle) & ((loop["loop_status"].astype(np.int64) & FREQ_LOCKED) != 0)
    if not np.any(mask):
        return None, ["cfo: no poll in TRACK with the frequency loop locked past the settling symbols"]
    residual = residual_hz(loop)[mask]
    figures = dict(polls=int(mask.sum()), rms_hz=rms(residual), mean_hz=float(np.mean(residual)),
                   largest_hz=float(np.max(np.abs(residual))), limit_hz=CFO_RMS_HZ)
    failures = [f"cfo: residual {figures['rms_hz']:.1f} Hz RMS"] if figures["rms_hz"] > CFO_RMS_HZ else []
    return figures, failures


# ARRIVAL TIME
def loop_timing_error(loop):
    delay = np.array([signed(e) + signed(c) for e, c in zip(loop["eph_delay"], loop["tl_corr"])], dtype=float)
    return delay / 2.0 ** 40 - loop["truth_delay"]


def arrival_valid(met):
    return (met["profile"].astype(np.int64) & ARRIVAL_VALID) != 0


def met_rows(met, loop, settle, arrival=False):
    """Metric sets with VALID, latched while the block was in TRACK past settling.

    With arrival set, only the sets whose ARRIVAL_VALID is set.
    """
    valid = (met["met_frame"].astype(np.int64) >> 31) & 1 == 1
    if arrival:
        valid &= arrival_valid(met)
    end = None if loop is None else loop.get("end_t")
    if end is not None:
        valid &= np.array([int(t) + wf.FRAME_LEN * T_ONE <= end for t in met["truth_arrival_t"]], dtype=bool)
    if loop is None:
        return valid
    mask = settled_track(dict(loop, end_t=None), settle)
    keep = np.zeros(valid.size, dtype=bool)
    for n, cycle in enumerate(met["cycle"]):
        before = np.searchsorted(loop["cycle"].astype(np.int64), int(cycle)) - 1
        keep[n] = valid[n] and before >= 0 and mask[before]
    return keep


def met_arrival_error(met):
    return np.array([signed(a - t) / T_ONE for a, t in zip(met["arrival_t"], met["truth_arrival_t"])])


def model_arrival(model, frame, arrival):
    """The model's arrival (samples) of a frame number nearest to the block's, None when there is none."""
    near = [m["arrival_t"] for m in model or [] if m["frame"] % 65536 == frame and
            abs(m["arrival_t"] - arrival) < wf.FRAME_LEN / 2]
    return min(near, key=lambda a: abs(a - arrival)) if near else None


def check_arrival(met, loop, settle, model=None, pooled=False):
    """MET_ARRIVAL against the truth is judged, the delay error of the window only reported.

    With pooled set the RMS is left to the pool of several runs.

    The ephemeris delay plus TL_CORR at a poll is where the timing loop holds
    the window at that moment, so its error is the loop's jitter rather than
    the arrival time of a frame.
    """
    if met is None:
        return None, ["arrival: no met.txt"]
    # MET_ARRIVAL does not wait for the loops to settle, so every set latched in TRACK counts
    keep = met_rows(met, loop, 0, arrival=True)
    failures = []
    empty = [int(f) & 0xFFFF for f, v, a in zip(met["met_frame"], arrival_valid(met), met["arrival_t"])
             if (int(f) >> 31) & 1 and not v and int(a) != 0]
    if empty:
        failures.append(f"arrival: MET_ARRIVAL is not 0 without ARRIVAL_VALID in frames {empty}")
    if not np.any(keep):
        return None, failures + ["arrival: no metric set in TRACK with ARRIVAL_VALID"]
    error = met_arrival_error(met)[keep]
    figures = dict(limit_samples=ARRIVAL_RMS, frames=int(keep.sum()), met_rms=rms(error),
                   met_mean=float(np.mean(error)), met_largest=float(np.max(np.abs(error))),
                   errors=[float(e) for e in error])
    if figures["met_rms"] > ARRIVAL_RMS and not pooled:
        failures.append(f"arrival: MET_ARRIVAL error {figures['met_rms']:.4f} samples RMS")
    if model:
        truth = np.array([int(t) for t in met["truth_arrival_t"]], dtype=float)[keep] / T_ONE
        arrival = truth + error
        frames = [int(f) & 0xFFFF for f in met["met_frame"][keep]]
        ours = [model_arrival(model, f, a) for f, a in zip(frames, arrival)]
        mine = np.array([o - t for o, t in zip(ours, truth) if o is not None])
        if mine.size:
            figures.update(model_frames=int(mine.size), model_rms=rms(mine))
        figures["per_frame"] = [dict(frame=f, error=float(e), model_error=None if o is None else float(o - t))
                                for f, e, o, t in zip(frames, error, ours, truth)]
    valid = ((met["met_frame"].astype(np.int64) >> 31) & 1 == 1) & arrival_valid(met)
    outside = []
    for f, c, e, t, k, v in zip(met["met_frame"], met["cycle"], met_arrival_error(met), met["truth_arrival_t"], keep,
                                valid):
        if v and not k:
            ours = model_arrival(model, int(f) & 0xFFFF, int(t) / T_ONE + e)
            outside.append(dict(frame=int(f) & 0xFFFF, cycle=int(c), error=float(e),
                                model_error=None if ours is None else ours - int(t) / T_ONE))
    figures["sets_outside_track"] = outside
    if loop is not None:
        mask = settled_track(loop, settle)
        if np.any(mask):
            delay = loop_timing_error(loop)[mask]
            figures.update(window_polls=int(mask.sum()), window_delay_rms=rms(delay),
                           window_delay_mean=float(np.mean(delay)))
    return figures, failures


# FFT WINDOW
def check_prefix(win, tap_ranges, states):
    """tap_ranges: (lo, hi) tap delays around the first path per channel state; states(cycle) -> state.

    The first window after an entry into SYNC or TRACK was placed before
    the acquisition result moved the mapping, so it is left out, as the
    testbench leaves it out.
    """
    if win is None:
        return None, ["prefix: no win.txt"]
    running = (win["mode"] == MODE_SYNC) | (win["mode"] == MODE_TRACK)
    active = running & np.concatenate([[False], running[:-1]])
    if not np.any(active):
        return None, ["prefix: no symbol in SYNC or TRACK"]
    failures = []
    margins = []
    disagree = 0
    for n in np.flatnonzero(active):
        lo, hi = tap_ranges[min(states(int(win["cycle"][n])), len(tap_ranges) - 1)]
        backoff = int(win["backoff"][n])
        offset = win["block_delay"][n] - win["truth_delay"][n]
        early = lo - (offset - backoff)
        late = (wf.CP_LEN - backoff + offset) - hi
        margins.append(min(early, late))
        if abs(early - win["early"][n]) > PREFIX_AGREEMENT or abs(late - win["late"][n]) > PREFIX_AGREEMENT:
            disagree += 1
    margins = np.array(margins)
    figures = dict(symbols=int(active.sum()), min_margin=float(margins.min()),
                   outside=int(np.sum(margins < 0)), testbench_disagrees=disagree)
    if figures["outside"]:
        first = int(win["cycle"][np.flatnonzero(active)[np.argmax(margins < 0)]])
        failures.append(f"prefix: {figures['outside']} windows leave the prefix, first at cycle {first}")
    if disagree:
        failures.append(f"prefix: the testbench's margins differ from the model's on {disagree} symbols")
    return figures, failures


# METRICS
def frame_reference(results):
    """Per frame: mean pilot SNR and decided-symbol EVM of the reference receiver."""
    out = {}
    for r in results:
        entry = out.setdefault(r.frame, dict(ppow=0.0, nvar=0.0, symbols=0, err=0.0, ref=0.0))
        entry["ppow"] += r.ppow
        entry["nvar"] += r.nvar
        entry["symbols"] += 1
        points, _ = wf.constellation(r.modulation)
        decided = points[np.argmin(np.abs(r.x[:, None] - points[None, :]), axis=1)]
        entry["err"] += float(np.sum(np.abs(r.x - decided) ** 2))
        entry["ref"] += float(np.sum(np.abs(decided) ** 2))
    return out


def db(value):
    return 10.0 * np.log10(value) if value > 0 else -np.inf


def check_metrics(met, loop, settle, results, snr_truth_db, model=None):
    if met is None:
        return None, ["metrics: no met.txt"]
    keep = met_rows(met, loop, settle)
    if not np.any(keep):
        return None, ["metrics: no valid metric set in TRACK"]
    reference = frame_reference(results)
    failures = []
    rows = []
    data_share = (2933 + 267 * 16.0 / 9.0) / 3200
    for n in np.flatnonzero(keep):
        frame = int(met["met_frame"][n]) & 0xFFFF
        row = dict(frame=frame, cycle=int(met["cycle"][n]))
        row["arrival_valid"] = bool(arrival_valid(met)[n])
        row["arrival_error"] = float(met_arrival_error(met)[n]) if row["arrival_valid"] else None
        row["cfo_error_hz"] = signed(met["cfo"][n], 32) * 2.0 ** -40 * SAMPLE_RATE - float(met["truth_hz"][n])
        ppow, nvar = int(met["ppow"][n]), int(met["nvar"][n])
        row["snr_db"] = db(ppow / nvar) if nvar else None
        evm_err, evm_ref = int(met["evm_err"][n]), int(met["evm_ref"][n])
        row["evm_db"] = db(evm_err / evm_ref) if evm_ref else None
        ref = reference.get(frame)
        if ref is not None:
            row["model_snr_db"] = db(ref["ppow"] / ref["nvar"])
            row["model_evm_db"] = db(ref["err"] / ref["ref"])
        if row["arrival_valid"] and abs(row["arrival_error"]) > MET_ARRIVAL_FRAME:
            failures.append(f"metrics: frame {frame} arrival off by {row['arrival_error']:.3f} samples")
        if model and row["arrival_valid"]:
            truth = int(met["truth_arrival_t"][n]) / T_ONE
            ours = model_arrival(model, frame, truth + row["arrival_error"])
            if ours is None:
                failures.append(f"metrics: frame {frame} has no arrival in the model")
            else:
                row["model_arrival_error"] = ours - truth
                row["arrival_vs_model"] = row["arrival_error"] - row["model_arrival_error"]
                if abs(row["arrival_vs_model"]) > MET_ARRIVAL_MODEL:
                    failures.append(f"metrics: frame {frame} arrival {row['arrival_vs_model']:.4f} samples from "
                                    "the model's")
        if abs(row["cfo_error_hz"]) > MET_CFO_FRAME_HZ:
            failures.append(f"metrics: frame {frame} CFO off by {row['cfo_error_hz']:.0f} Hz")
        if row["snr_db"] is None or row["evm_db"] is None:
            failures.append(f"metrics: frame {frame} has a zero noise variance or EVM reference sum")
        elif ref is None:
            failures.append(f"metrics: frame {frame} has no reference symbols")
        else:
            if abs(row["snr_db"] - row["model_snr_db"]) > MET_SNR_MODEL_DB:
                failures.append(f"metrics: frame {frame} SNR {row['snr_db']:.2f} dB, model {row['model_snr_db']:.2f}")
            if abs(row["evm_db"] - row["model_evm_db"]) > MET_EVM_MODEL_DB:
                failures.append(f"metrics: frame {frame} EVM {row['evm_db']:.2f} dB, model {row['model_evm_db']:.2f}")
        if snr_truth_db is not None and row["snr_db"] is not None:
            # pilot SNR is |H|^2 / nvar + 9/16 with |H|^2 / nvar the data-bin SNR
            expected = db(10 ** (snr_truth_db / 10) / data_share + 9.0 / 16.0)
            row["truth_snr_db"] = expected
            # a frame that the model also receives badly (a pull-in while LLRs flow) is judged by the model alone
            degraded = ref is not None and abs(row["model_snr_db"] - expected) > MET_SNR_TRUTH_DB
            if not degraded and abs(row["snr_db"] - expected) > MET_SNR_TRUTH_DB:
                failures.append(f"metrics: frame {frame} SNR {row['snr_db']:.2f} dB, channel {expected:.2f}")
        rows.append(row)
    return dict(frames=rows), failures


# DELAY PROFILE
def q16(value):
    return signed(value, 32) / 65536.0


def model_result(results, frame):
    """The model's profile result of a frame number taken in TRACK, None when there is none."""
    near = [r for r in results or [] if r["frame"] % 65536 == frame and r["mode"] == "track"]
    return near[-1] if near else None


def check_profile(met, loop, settle, results, expect_none=(), expect_outside=()):
    """MET_PROFILE flags and counts against the model, and the frames a case expects without arrival."""
    if met is None:
        return None, ["profile: no met.txt"]
    keep = met_rows(met, loop, 0)
    failures = [] if np.any(keep) or expect_none or expect_outside else ["profile: no valid metric set in TRACK"]
    rows = []
    for n in np.flatnonzero(keep):
        frame = int(met["met_frame"][n]) & 0xFFFF
        word = int(met["profile"][n])
        row = dict(frame=frame, count=word & 0xFF, found=bool(word & ARRIVAL_VALID), outside=bool(word & OUTSIDE),
                   first_path=q16(met["first_path"][n]), last_tap=q16(met["last_tap"][n]),
                   kept_power=int(met["kept_power"][n]))
        ours = model_result(results, frame)
        if ours is not None:
            row.update(model_count=ours["count"], model_found=bool(ours["found"]),
                       model_outside=bool(ours["outside"]))
            if ours["found"]:
                row.update(model_first_path=ours["first_path"], model_last_tap=ours["last_tap"])
            # a frame at a change of mode can hold one profile more or less on either side
            if ours["count"] == row["count"] and (ours["found"], ours["outside"]) != (row["found"], row["outside"]):
                failures.append(f"profile: frame {frame} found {row['found']} outside {row['outside']}, model "
                                f"{ours['found']} {ours['outside']}")
        if row["found"] and row["kept_power"] == 0:
            failures.append(f"profile: frame {frame} has an arrival and no kept power")
        if row["found"] and row["last_tap"] < row["first_path"] - 3.0:
            failures.append(f"profile: frame {frame} last kept tap {row['last_tap']:.2f} before the first path")
        rows.append(row)

    # expectations hold for the first set of a frame number, in any mode
    first = {}
    for n in np.flatnonzero((met["met_frame"].astype(np.int64) >> 31) & 1 == 1):
        first.setdefault(int(met["met_frame"][n]) & 0xFFFF, int(met["profile"][n]))
    for frame in expect_none:
        if frame not in first:
            failures.append(f"profile: no metric set of frame {frame}")
        elif first[frame] & ARRIVAL_VALID:
            failures.append(f"profile: frame {frame} reports an arrival, the case expects none")
    for frame in expect_outside:
        if frame not in first:
            failures.append(f"profile: no metric set of frame {frame}")
        elif not first[frame] & OUTSIDE:
            failures.append(f"profile: frame {frame} has no kept tap outside the window's span")
    return dict(frames=rows), failures


# LOSS OF LOCK
def check_holdover(loop, status, model_losses, expected):
    """The block leaves TRACK for HOLDOVER, and the model loses lock on the expected detector."""
    if loop is None:
        return None, ["holdover: no loop.txt"]
    modes = loop["mode"].astype(np.int64)
    entries = int(np.sum((modes[1:] == MODE_HOLDOVER) & (modes[:-1] == MODE_TRACK)))
    figures = dict(track_to_holdover=entries, lock_lost_count=status.get("LOCK_LOST_COUNT"),
                   model_losses=model_losses, expected=expected)
    failures = []
    if entries == 0:
        failures.append("holdover: the block never moved from TRACK to HOLDOVER")
    if not status.get("LOCK_LOST_COUNT"):
        failures.append("holdover: LOCK_LOST_COUNT is zero")
    if expected and expected not in model_losses:
        failures.append(f"holdover: the model lost lock by {model_losses}, the case expects {expected}")
    return figures, failures
