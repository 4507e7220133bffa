"""Checks tb_profile's results against the reference model of the delay profile."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import profile as pm  # noqa: E402

Q16 = float(1 << 16)
Q40 = float(1 << 40)
POWER_SCALE = float(1 << 20)  # model power over the unit's power
DELAY_TOL = 1.0 / 256
LAST_TOL = 1e-3
POWER_TOL = 0.005
THRESHOLD_SPREAD = 0.005
BIAS_LIMIT = 1.0 / 64
LINE_LIMIT = 1.0 / 64  # offset of a noiseless drift line against its first path
DC_TOL = 1.5  # LSB of the transform input
PASS = 3200
ACTIVE = np.concatenate([np.arange(-1600, 0), np.arange(1, 1601)])


def comb_of(values):
    """Entries on k = 3m from a pass in stream order, as a mapping k -> H."""
    h = {}
    for k, value in zip(ACTIVE, values):
        if k % 3 == 0 and abs(k) <= 1599:
            h[int(k)] = value
    return h


class Frame:
    def __init__(self):
        self.profiles = []  # (h mapping, backoff, symbol, loop terms (u, n, c))


def expected_results(stim):
    """Frame results that the script should produce, in order."""
    lines = stim.read_text().split("\n")
    backoff = [32, 32]
    code = 0x1000
    valid = 0
    delay = delay0 = rate = 0.0
    updates = 0
    snapshots = {}
    frame = Frame()
    results = []
    pending_commit = None
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if not fields:
            continue
        cmd = fields[0]
        if cmd == "G":
            backoff = [int(fields[1]), int(fields[2])]
        elif cmd == "H":
            code = int(fields[1])
        elif cmd == "V":
            level = int(fields[1])
            if valid and not level:
                frame = Frame()
            valid = level
        elif cmd == "R":
            frame = Frame()
            delay = delay0 = rate = 0.0
            updates = 0
            snapshots = {}
        elif cmd == "L":
            delay = int(fields[1]) / Q40
        elif cmd == "T":
            rate = int(fields[1]) / Q40
            updates += 1
        elif cmd == "S":
            symbol = int(fields[2])
            snapshots[symbol] = (delay, delay0, rate, updates)
        elif cmd == "C":
            results.append((int(fields[1]) - 1, frame, code))
            frame = Frame()
            delay0 = delay
            updates = 0
        elif cmd == "D":
            # a frame commit during a pending close opens its frame and closes none
            frame = Frame()
            delay0 = delay
            updates = 0
        elif cmd == "K":
            pending_commit = int(fields[2])
        elif cmd == "P":
            gen, symbol, refresh = int(fields[1]), int(fields[3]), int(fields[4])
            values = []
            for line in lines[index:index + PASS]:
                re, im = line.split()
                values.append(int(re) + 1j * int(im))
            index += PASS
            if refresh and valid:
                d_s, d_0, r_s, n_s = snapshots.get(symbol, (0.0, 0.0, 0.0, 0))
                frame.profiles.append((comb_of(values), backoff[gen], symbol, pm.terms(d_s, d_0, r_s, n_s)))
            # a commit inside a pass closes the frame with that pass in it
            if pending_commit is not None:
                results.append((pending_commit - 1, frame, code))
                frame = Frame()
                delay0 = delay
                updates = 0
                pending_commit = None
    return results


def predict(frame, code):
    groups = [pm.Group(), pm.Group()]
    for h, backoff, symbol, terms in frame.profiles:
        group = pm.group_of(symbol)
        if group is None:
            raise ValueError(f"profile of symbol {symbol} belongs to no group")
        groups[group].add(pm.powers(pm.entries(h, backoff)), *terms)
    backoff = frame.profiles[-1][1] if frame.profiles else 0
    return pm.frame_result(groups[0], groups[1], backoff, code)


def parse(out):
    results = []
    for line in out.read_text().split("\n"):
        fields = line.split()
        if fields and fields[0] == "R":
            values = [int(v) for v in fields[1:]]
            results.append(dict(frame=values[0], found=bool(values[1]), outside=bool(values[2]),
                                count=values[3], backoff=values[4], first_path=values[5] / Q16,
                                mean_path=values[6] / Q16, last_tap=values[7] / Q16, kept_power=values[8],
                                offset=values[9] / Q16, cycle=values[10]))
    return results


def dc_words(out):
    return [[int(v) for v in line.split()[1:]] for line in out.read_text().split("\n") if line.startswith("D ")]


def main():
    folder = pathlib.Path(sys.argv[1])
    meta = json.loads((folder / "case.json").read_text())
    expected = expected_results(folder / "stim.txt")
    seen = parse(folder / "out.txt")
    errors = []
    if len(seen) != len(expected):
        errors.append(f"{len(seen)} results, expected {len(expected)}")
    report = []
    for number, ((frame_no, frame, code), rtl) in enumerate(zip(expected, seen)):
        model = predict(frame, code)
        tag = f"result {number} (frame {frame_no})"
        if rtl["frame"] != frame_no % 65536:
            errors.append(f"{tag}: frame {rtl['frame']}")
        if rtl["count"] != model["count"]:
            errors.append(f"{tag}: count {rtl['count']}, expected {model['count']}")
        if rtl["found"] != model["found"]:
            errors.append(f"{tag}: found {rtl['found']}, expected {model['found']}")
            continue
        if not model["found"]:
            if rtl["outside"] or rtl["first_path"] or rtl["mean_path"] or rtl["offset"] or rtl["kept_power"] \
                    or rtl["last_tap"]:
                errors.append(f"{tag}: fields not zero without an arrival")
            report.append(f"{tag}: count {rtl['count']}, no arrival")
            continue
        if rtl["backoff"] != model["backoff"]:
            errors.append(f"{tag}: backoff {rtl['backoff']}, expected {model['backoff']}")
        if rtl["outside"] != model["outside"]:
            errors.append(f"{tag}: outside {rtl['outside']}, expected {model['outside']}")
        first_error = rtl["first_path"] - model["first_path"]
        mean_error = rtl["mean_path"] - model["mean_path"]
        offset_error = rtl["offset"] - model["offset"]
        last_error = rtl["last_tap"] - model["last_tap"]
        # A tap within rounding of the threshold may go either way, so the
        # kept power is compared with the model's at thresholds 0.5 % apart.
        power_model = model["kept_power"] / POWER_SCALE
        power_error = (rtl["kept_power"] - power_model) / max(power_model, 1.0)
        bounds = [predict(frame, min(0xFFFF, round(code * factor)))["kept_power"] / POWER_SCALE
                  for factor in (1 - THRESHOLD_SPREAD, 1 + THRESHOLD_SPREAD)]
        low, high = min(bounds + [power_model]), max(bounds + [power_model])
        power_inside = low * (1 - POWER_TOL) <= rtl["kept_power"] <= high * (1 + POWER_TOL)
        if abs(first_error) > DELAY_TOL:
            errors.append(f"{tag}: first path {rtl['first_path']:.5f}, model {model['first_path']:.5f}")
        if abs(mean_error) > DELAY_TOL:
            errors.append(f"{tag}: mean path {rtl['mean_path']:.5f}, model {model['mean_path']:.5f}")
        if abs(offset_error) > DELAY_TOL:
            errors.append(f"{tag}: offset {rtl['offset']:.5f}, model {model['offset']:.5f}")
        if abs(last_error) > LAST_TOL:
            errors.append(f"{tag}: last tap {rtl['last_tap']:.5f}, model {model['last_tap']:.5f}")
        if not power_inside:
            errors.append(f"{tag}: kept power {rtl['kept_power']}, model {power_model:.1f}")
        groups = ("E" if model["groups"][0]["found"] else "-") + ("L" if model["groups"][1]["found"] else "-")
        report.append(f"{tag}: count {rtl['count']}, groups {groups}, {'line' if model['line'] else 'rate'}, "
                      f"o {rtl['first_path']:.5f} ({first_error:+.5f}), d_m {rtl['mean_path']:.5f} "
                      f"({mean_error:+.5f}), "
                      f"offset {rtl['offset']:.5f} ({offset_error:+.5f}), last {rtl['last_tap']:.4f}, "
                      f"kept power {rtl['kept_power']} ({power_error:+.4f}), outside {int(rtl['outside'])}, "
                      f"cycle {rtl['cycle']}")

        # the line's choice, and a noiseless line against the path it was drawn from
        lines = meta.get("line", [])
        if 0 < frame_no <= len(lines) and bool(lines[frame_no - 1]) != model["line"]:
            errors.append(f"{tag}: the model takes the {'line' if model['line'] else 'rate state'}, "
                          f"the case was drawn for the other")
        line_truth = meta.get("line_truth", [])
        if 0 < frame_no <= len(line_truth) and line_truth[frame_no - 1] is not None:
            miss = rtl["offset"] - line_truth[frame_no - 1]
            report.append(f"{tag}: line first path {line_truth[frame_no - 1]:.5f}, miss {miss:+.5f}")
            if abs(miss) > LINE_LIMIT:
                errors.append(f"{tag}: offset {rtl['offset']:.5f} misses the line's first path by {miss:+.5f}")

        # bias of one path against the noiseless truth
        if "truth" in meta and 0 < frame_no <= len(meta["truth"]):
            taps = [tuple(t) for t in meta["truth"][frame_no - 1]]
            truth = pm.truth_first_path(taps, model["backoff"], code)
            bias = rtl["first_path"] - model["backoff"] - truth
            report.append(f"{tag}: truth {truth:.5f}, bias {bias:+.5f}")
            if truth is None or abs(bias) > BIAS_LIMIT:
                errors.append(f"{tag}: bias {bias:+.5f} against the truth")


    # DC fill and the entry of m = 1, eight times the estimate, in every accepted profile
    if meta.get("dc_entry"):
        words = dc_words(folder / "out.txt")
        profiles = [p for _, frame, _ in expected for p in frame.profiles]
        if len(words) != len(profiles):
            errors.append(f"{len(words)} DC words for {len(profiles)} profiles")
        for number, (word, (h, backoff, _, _)) in enumerate(zip(words, profiles)):
            entries = pm.entries(h, backoff)
            want = [8 * entries[pm.M_MAX], 8 * pm.TAPER[pm.M_MAX + 1] * entries[pm.M_MAX + 1]]
            seen_dc = [word[0] + 1j * word[1], word[2] + 1j * word[3]]
            error = max(abs(a - b) for a, b in zip(seen_dc, want))
            report.append(f"profile {number}: DC {seen_dc[0]} against {want[0]:.2f}, error {error:.2f} LSB")
            if error > DC_TOL:
                errors.append(f"profile {number}: DC word {word}, model {want}")

    if "outside" in meta:
        flags = [int(r["outside"]) for r in seen]
        if flags[:len(meta["outside"])] != meta["outside"]:
            errors.append(f"outside flags {flags}, expected {meta['outside']}")
    if "found" in meta:
        flags = [int(r["found"]) for r in seen]
        if flags[:len(meta["found"])] != meta["found"]:
            errors.append(f"found flags {flags}, expected {meta['found']}")

    if meta.get("commit_at_close"):
        marks = [line.split() for line in (folder / "out.txt").read_text().split("\n")]
        commits = {m[2] for m in marks if m[:2] == ["A", "commit"]}
        starts = {m[2] for m in marks if m[:2] == ["A", "evaluate"]}
        if not commits & starts:
            errors.append("no frame commit fell in the cycle of a close start")

    print("\n".join(report))
    if errors:
        print("\n".join(errors))
        sys.exit(1)
    print(f"profile check passed: {len(seen)} results")


if __name__ == "__main__":
    main()
