import json
import pathlib
import sys

import numpy as np

import model

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import acq as ref_acq  # noqa: E402

CFO_MODEL_TOL = 1e-3     # subcarriers, unit against reference model
TIMING_MODEL_TOL = 0.02  # samples, unit against reference model
OFFSET_MODEL_TOL = 0.02  # samples, modulo the slope's period
OFFSET_TRUTH_TOL = 0.5   # samples, single path inside the window
SHIFT_MODEL_TOL_DB = -30.0  # product against the model, an adjacent tap entry lies about 35 dB down
PERIOD = 4096 / 12


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_results(path):
    results, status, errors, events = [], None, None, {}
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "event":
            events[int(words[1])] = int(words[2])
        elif words[0] == "result":
            results.append(dict(cycle=int(words[1]), ok=int(words[2]),
                                cfo=signed(int(words[3], 16), 48) / 2.0 ** 48,
                                timing=signed(int(words[4], 16), 64) / 2.0 ** 40,
                                frame=int(words[5], 16),
                                offset=signed(int(words[6], 16), 64) / 2.0 ** 40))
        elif words[0] == "status":
            status = [int(words[1]), int(words[2]), int(words[3]), int(words[4])]
        elif words[0] == "errors":
            errors = int(words[1])
    return results, status, errors, events


def read_blocks(path):
    """Product and inverse blocks recorded at the ports, as (first cycle, last cycle, values)."""
    blocks = {"f": [], "c": [], "y": []}
    current = {}
    for line in path.read_text().splitlines():
        words = line.split()
        kind, cycle, first, last = words[0], int(words[1]), int(words[2]), int(words[3])
        if first:
            current[kind] = dict(start=cycle, values=np.zeros(4096, dtype=complex), count=0)
        block = current.get(kind)
        if block is None:
            continue
        if kind == "f":
            index, i, q = block["count"], words[4], words[5]
        else:
            index, i, q = int(words[4], 16), words[5], words[6]
        block["values"][index] = signed(int(i, 16), 16) + 1j * signed(int(q, 16), 16)
        block["count"] += 1
        if last:
            if block["count"] == 4096:
                blocks[kind].append((block["start"], cycle, block["values"]))
            current.pop(kind)
    return blocks


def main():
    out = pathlib.Path(sys.argv[1])
    meta = json.loads((out / "meta.json").read_text())
    c = meta["cfg"]
    cfg = model.Config(c["window"], c["ac_threshold"], c["peak_threshold"], c["agree_tol"])
    ref_cfg = ref_acq.Config(window=c["window"], ac_threshold=c["ac_threshold"],
                             peak_threshold=c["peak_threshold"], agree_tol=c["agree_tol"],
                             fp_threshold=c["fp_threshold"])
    results, status, errors, events = read_results(out / "out.txt")
    blocks = read_blocks(out / "blocks.txt") if meta.get("chain") else None
    failures = []
    if errors != 0:
        failures.append(f"testbench status checks: {errors}")
    used = set()
    oks = fails = 0
    resets = [c for att in meta["attempts"] for c in att["resets"]]
    last_reset = max(resets) if resets else -1
    for index, att in enumerate(meta["attempts"]):
        truth = att["truth"]
        expect = att["expect"]
        mine = [k for k, r in enumerate(results)
                if att["first_cycle"] <= r["cycle"] <= att["last_cycle"]]
        used.update(mine)
        label = f"attempt {index} (frame {truth['frame']}, expect {expect})"
        if expect == "none":
            if mine:
                failures.append(f"{label}: result after an abandoned attempt")
            for at in att["busy_events"]:
                if events.get(at) != 1:
                    failures.append(f"{label}: unit not busy at the event in cycle {at}")
            print(f"{label}: no result as expected" if not mine else f"{label}: unexpected result")
            continue
        if len(mine) != 1:
            failures.append(f"{label}: {len(mine)} results")
            continue
        r = results[mine[0]]
        if att["no_blocks"]:
            timeout = r["cycle"] - att["preamble_end_cycle"]
            print(f"{label}: ok {r['ok']} without product and inverse blocks, after {timeout} cycles")
            if r["ok"] or r["frame"] != truth["frame"] & 0xFFFF:
                failures.append(f"{label}: ok {r['ok']} frame {r['frame']} after a timeout")
            fails += r["cycle"] > last_reset
            continue
        if r["cycle"] > last_reset:
            oks += r["ok"]
            fails += 1 - r["ok"]
        z = np.load(out / f"attempt{index}.npz")
        finv, cir, cir_end = z["finv"], z["cir"], att["cir_end_cycle"]
        if blocks is not None:
            inside = [[b for b in blocks[kind] if att["first_cycle"] <= b[0] < r["cycle"]]
                      for kind in ("f", "c")]
            if not inside[0] or not inside[1]:
                failures.append(f"{label}: no product or inverse block before the result")
                continue
            finv, cir, cir_end = inside[0][-1][2], inside[1][-1][2], inside[1][-1][1]
        ref = model.attempt(z["samples"], z["times"], 0, cir, att["backoff"], cfg)
        # first path and slope offset of the reference model on the same streams
        cir_product = np.fft.fft(cir)
        peak = ref_acq.cir_peak(cir_product, att["backoff"], ref_cfg)
        path = ref_acq.first_path(cir_product, att["backoff"], peak["lag"], ref_cfg)
        slope = ref_acq.slope_phase(finv) * PERIOD
        if blocks is not None:
            # the estimator's product against the model's, on the FFT's own preamble bins
            spectra = [b for b in blocks["y"] if att["first_cycle"] <= b[0] < r["cycle"]]
            if not spectra:
                failures.append(f"{label}: no preamble spectrum before the result")
                continue
            expected = ref_acq.preamble_product(ref_acq.shift_bins(spectra[-1][2], ref["cfo"]),
                                                truth.get("root", meta["root"])) / np.sqrt(2)
            shift_error = 10 * np.log10(np.sum(np.abs(finv - expected) ** 2) / np.sum(np.abs(expected) ** 2))
            print(f"{label}: product {shift_error:.1f} dB from the model")
            if shift_error > SHIFT_MODEL_TOL_DB:
                failures.append(f"{label}: product {shift_error:.1f} dB from the model")
        ref_timing = path["delay"]
        ref_offset = ref_acq.wrap_offset(slope - att["backoff"] - ref_timing)
        offset_error = ref_acq.wrap_offset(r["offset"] - ref_offset)
        latency = r["cycle"] - att["preamble_end_cycle"]
        own = r["cycle"] - cir_end
        cfo_truth = (r["cfo"] - truth["cfo"]) * 4096
        timing_truth = r["timing"] - truth["first_path"]
        print(f"{label}: ok {r['ok']} (model {int(ref['ok'])}: crossed {int(ref['crossed'])} "
              f"agree {int(ref['agree'])} peak {int(ref['peak_passed'])}, metric {ref['metric']:.3f}, "
              f"peak/mean {ref['peak_ratio']:.1f}), cfo error {cfo_truth:+.5f} sc, timing error "
              f"{timing_truth:+.3f} samples, latency {latency} cycles ({own} after the last CIR bin), "
              f"against the model cfo {(r['cfo'] - ref['cfo']) * 4096:+.2e} sc timing "
              f"{r['timing'] - ref_timing:+.4f} offset {offset_error:+.4f} (offset {r['offset']:+.3f})")
        if r["frame"] != truth["frame"] & 0xFFFF:
            failures.append(f"{label}: frame {r['frame']}")
        if bool(r["ok"]) != ref["ok"] and not att.get("marginal"):
            failures.append(f"{label}: ok {r['ok']} but model says {int(ref['ok'])}")
        if expect == "ok" and not r["ok"]:
            failures.append(f"{label}: failed")
        if expect == "fail" and r["ok"]:
            failures.append(f"{label}: false detection")
        if r["ok"] and ref["ok"]:
            if abs(r["cfo"] - ref["cfo"]) * 4096 > CFO_MODEL_TOL:
                failures.append(f"{label}: cfo {r['cfo']:.3e} against model {ref['cfo']:.3e}")
            if abs(r["timing"] - ref_timing) > TIMING_MODEL_TOL:
                failures.append(f"{label}: timing {r['timing']:.4f} against model {ref_timing:.4f}")
            if abs(offset_error) > OFFSET_MODEL_TOL:
                failures.append(f"{label}: offset {r['offset']:.4f} against model {ref_offset:.4f}")
        if r["ok"] and expect in ("ok", "either"):
            if abs(cfo_truth) > att["cfo_tol"]:
                failures.append(f"{label}: cfo off the channel by {cfo_truth:+.5f} subcarriers")
            if abs(timing_truth) > att["timing_tol"]:
                failures.append(f"{label}: timing off the channel by {timing_truth:+.3f} samples")
            single = len(att.get("taps", [[0, 1]])) == 1
            if single and att["timing_tol"] <= OFFSET_TRUTH_TOL and abs(r["offset"]) > OFFSET_TRUTH_TOL:
                failures.append(f"{label}: offset {r['offset']:+.3f} samples on a single path")
    extra = set(range(len(results))) - used
    if extra:
        failures.append(f"{len(extra)} results outside every attempt")
    if status is not None and (status[2] != oks or status[3] != fails):
        failures.append(f"status counts {status[2]}/{status[3]}, results {oks}/{fails}")
    for f in failures:
        print("FAIL", f)
    print(f"{meta['case']}: {len(results)} results, {len(failures)} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
