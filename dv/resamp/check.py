"""Compare the resampler's recorded output with the behavioral model and the analytic signal."""
import json
import pathlib
import sys

import numpy as np

import model

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "rtl" / "resamp" / "gen"))
import farrow_coeffs  # noqa: E402

SLOT_TO_ITEM = 7
MAX_FARROW_ERROR = 2.0  # LSB against the floating-point Farrow with the specified table
MAX_NMSE_DB = -34.0  # against the analytic signal at the exact TX times


def word_value(word):
    return -1 if any(c in "xXzZ" for c in word) else int(word, 16)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def main():
    folder = pathlib.Path(sys.argv[1])
    meta = json.loads((folder / "meta.json").read_text())
    stim = [[int(w, 16) for w in line.split()] for line in open(folder / "stim.txt")]
    out = [[word_value(w) for w in line.split()] for line in open(folder / "out.txt")]
    cycles = len(stim)
    reset = [row[0] == 0 for row in stim] + [False] * 200
    epoch_used, loop_used = model.effective(
        [dict(rst=row[0], valid=row[1], epoch=row[7], loop=signed(row[8], 64), update=row[11],
              sw=row[12], apply=row[13]) for row in stim])

    # A switch flag or an anchor pulse on an invalid slot moves to the next valid slot
    def carried(column):
        marks = [0] * cycles
        carry = 0
        for c in range(cycles):
            flag = stim[c][column] or carry
            carry = 0
            if reset[c]:
                continue
            if stim[c][1]:
                marks[c] = int(bool(flag))
            else:
                carry = int(bool(flag))
        return marks

    switch = carried(12)
    anchored = carried(9)

    # Slots that enter the window, grouped by resets, and within a reset by
    # breaks. A break is a valid slot whose T step from the previous valid
    # slot is out of range, and the window restarts on it.
    # Each slot also carries the number of valid unmarked slots up to it since
    # the last marked one, counted over breaks and up to the window length.
    epochs = [[[]]]
    breaks = []
    last_t = None
    clean = model.WINDOW
    for c in range(cycles):
        if reset[c]:
            if epochs[-1][-1]:
                epochs.append([[]])
            last_t = None
            clean = model.WINDOW
            continue
        if stim[c][1] != 1:
            continue
        clean = 0 if stim[c][14] else min(clean + 1, model.WINDOW)
        t_step = None if last_t is None else (stim[c][5] - last_t) % 2**64
        last_t = stim[c][5]
        if t_step is not None and model.is_break(t_step):
            breaks.append(c)
            if epochs[-1][-1]:
                epochs[-1].append([])
        if any(reset[c:c + SLOT_TO_ITEM]):
            continue
        gap, xi, xq, t, delay = stim[c][2:7]
        u = model.tx_time(t, signed(delay, 64), epoch_used[c], loop_used[c])
        offset = epoch_used[c] + (signed(delay, 64) >> 24) + (loop_used[c] >> 24)
        epochs[-1][-1].append(dict(cycle=c, u=u, offset=offset, gap=gap, sw=switch[c],
                                   anchor=anchored[c], x=complex(signed(xi, 16), signed(xq, 16)),
                                   stale=stim[c][14], clean=clean))

    shadow = lambda cycle: stim[min(cycle, cycles - 1)][10]
    entries = [stim[0][10], stim[0][10]]
    emissions = []
    counts = None
    m_next = None
    anchor_frames = []
    lost = []
    anchors = []
    for groups in epochs:
        decided = []
        group_of = {}
        for slots in groups:
            first = len(decided)
            for i in range(len(slots) - 4):
                decision = slots[i + 4]["cycle"] + SLOT_TO_ITEM
                if any(reset[slots[i + 4]["cycle"]:decision + 1]):
                    break
                decided.append(dict(n=i, u=slots[i]["u"], cycle=decision,
                                    anchor=bool(slots[i]["sw"] or slots[i]["anchor"]),
                                    pulse=bool(slots[i]["anchor"]), switch=bool(slots[i]["sw"]),
                                    marked=slots[i + 4]["clean"] < model.WINDOW))
                group_of[decision] = slots
            if len(decided) > first:
                decided[first]["restart_before"] = True
        if not decided:
            continue
        decided[0]["reset_before"] = True
        found, counts, m_next, lost_here, anchors_here, frames_here = model.run(decided, shadow, entries)
        lost += lost_here
        anchors += anchors_here
        anchor_frames += frames_here
        for item in found:
            item["slots"] = group_of[item["cycle"]]
            if not any(reset[item["cycle"]:item["cycle"] + model.DECISION_TO_OUTPUT]):
                emissions.append(item)

    errors = []
    got = [(c, row) for c, row in enumerate(out) if row[0] != 0]
    print(f"{len(got)} samples out, {len(emissions)} expected, counts {counts}")
    if len(got) != len(emissions):
        errors.append(f"sample count {len(got)} != {len(emissions)}")
    coef = farrow_coeffs.quantized() / 2.0**farrow_coeffs.FRAC_W
    sig = meta["signal"]
    diff_power = 0.0
    sig_power = 0.0
    worst = 0.0
    deltas = []
    commits = 0
    for (cycle, row), want in zip(got, emissions):
        valid, disc, xi, xq, frame, symbol, sample, gen, commit, commit_gen = row[:10]
        f, s, i = model.split(want["m"])
        if cycle != want["cycle"] + model.DECISION_TO_OUTPUT:
            errors.append(f"cycle {cycle}: sample m={want['m']} due in {want['cycle'] + model.DECISION_TO_OUTPUT}")
        if (frame, symbol, sample, gen) != (f, s, i, f & 1):
            errors.append(f"cycle {cycle}: tag {frame},{symbol},{sample} expected {f},{s},{i}")
        if (disc, commit) != (int(want["disc"]), int(want["commit"])):
            errors.append(f"cycle {cycle}: disc/commit {disc},{commit} expected "
                          f"{int(want['disc'])},{int(want['commit'])}")
        if commit and commit_gen != (f & 1):
            errors.append(f"cycle {cycle}: commit generation {commit_gen}")
        slots = want["slots"]
        base = want["base"]
        if commit and want["commit"]:
            start = want["m"] - want["m"] % model.FRAME_LEN
            expect_t = model.rx_time(slots[base]["u"], slots[base]["offset"], start) % 2**64
            commits += 1
            if row[14] != expect_t:
                errors.append(f"cycle {cycle}: commit time {row[14]:x} expected {expect_t:x}")
        if base - 3 < 0 or base + 5 > len(slots):
            continue
        window = np.array([slots[k]["x"] for k in range(base - 3, base + 5)])
        expect = model.farrow(coef, window, 3, want["mu"])
        y = complex(signed(xi, 16), signed(xq, 16))
        error = max(abs(y.real - expect.real), abs(y.imag - expect.imag))
        worst = max(worst, error)
        deltas.append((y - expect, want["mu"], abs(expect)))
        if error > MAX_FARROW_ERROR:
            errors.append(f"cycle {cycle}: data {y} expected {expect:.2f}")
        # A marked slot may carry the old line's delay, so only the Farrow sum checks it
        if not any(slots[k]["gap"] or slots[k]["stale"] for k in range(base - 3, base + 5)):
            exact = sum(sig["amp"] * np.exp(1j * (2 * np.pi * fr * want["m"] + ph))
                        for fr, ph in zip(sig["freqs"], sig["phases"]))
            diff_power += abs(y - exact) ** 2
            sig_power += abs(exact) ** 2
    print(f"{commits} commit times checked")
    if not commits:
        errors.append("no commit time checked")
    if deltas:
        mean = np.mean([v[0] for v in deltas])
        print(f"mean difference to the Farrow model {mean:.3f}")
    nmse = 10 * np.log10(diff_power / sig_power) if sig_power else 0.0
    print(f"largest difference to the Farrow model {worst:.2f} LSB, "
          f"error to the exact signal {nmse:.1f} dB")
    if nmse > MAX_NMSE_DB:
        errors.append(f"interpolation error {nmse:.1f} dB above {MAX_NMSE_DB}")

    # Order of the TX indices between re-anchors
    ms = [w["m"] for w in emissions]
    for k in range(1, len(ms)):
        if emissions[k]["disc"]:
            continue
        if ms[k] <= ms[k - 1]:
            errors.append(f"TX index not increasing at {ms[k]}")
    last = out[-1]
    skip, omit = last[11], last[12]
    anchor_count, window_errors = last[13] >> 16, last[13] & 0xFFFF
    print(f"skips {skip}, omitted {omit}, anchors {anchor_count}, window errors {window_errors}")
    if counts and (skip, omit, anchor_count, window_errors) != (
            counts["skip"], counts["omit"], counts["anchor"], counts["window_error"]):
        errors.append(f"counts differ from model {counts}")

    # The case must reach its corner
    if meta["case"] == "window_error_frame":
        first = [m for m in lost if m % model.FRAME_LEN == 0]
        print(f"window errors on a frame's first sample: {len(first)}")
        if not first:
            errors.append("no window error on a frame's first sample")
    if meta["case"] == "anchor_step":
        print(f"anchor slots {sum(anchored)}, switch slots {sum(switch)}")
        if sum(anchored) != 2 or sum(switch) != 1:
            errors.append("anchor or switch slots missing")
    if meta["case"] == "acq_small_step":
        held = counts["held"] if counts else 0
        print(f"window samples held for a re-anchor: {held}")
        if held < 1:
            errors.append("no step met the slot before its anchor inside a window")
    if meta["case"] in ("stale", "stale_run"):
        # A marked window never re-anchors, unless its base is a switch slot
        valid_cycles = [c for c in range(cycles) if stim[c][1] and not reset[c]]
        position = {c: k for k, c in enumerate(valid_cycles)}
        for a in anchors:
            newest = position.get(a - SLOT_TO_ITEM)
            if newest is None or newest < model.WINDOW - 1:
                continue
            window = valid_cycles[newest - model.WINDOW + 1:newest + 1]
            if switch[window[model.WINDOW // 2]]:
                continue
            if any(stim[c][14] for c in window):
                errors.append(f"re-anchor in decision cycle {a} on a marked window")
        # A mark holds only a re-anchor, which comes on the first unmarked
        # window: one for a mark over the first slot after the enable, a break,
        # an anchor pulse or a delay step that takes the lag out of [-2, 2],
        # none for a mark alone, and the switch's own for a switch slot that
        # is the base of a marked window
        first_valid = valid_cycles[0]
        fed = [signed(row[6], 64) / 2.0**40 for row in stim]
        runs = []
        for c in range(cycles):
            if stim[c][14] and (c == 0 or not stim[c - 1][14]):
                runs.append([c, c])
            if stim[c][14]:
                runs[-1][1] = c
        alone = 0
        for k, (start, end) in enumerate(runs):
            stop = runs[k + 1][0] if k + 1 < len(runs) else cycles
            inside = [a for a in anchors if start <= a < stop]
            switches = sum(1 for c in range(start, end + 5) if switch[c])
            reasons = [c for c in range(start, end + 1)
                       if c == first_valid or c in breaks or anchored[c]]
            reasons += [c for c in range(start + 1, end + 5) if abs(fed[c] - fed[c - 1]) > 3.5]
            # the first unmarked window is decided with slot end + WINDOW
            clean_at = end + model.WINDOW + SLOT_TO_ITEM
            print(f"mark over cycles {start} to {end}: re-anchors in decision cycles {inside}, "
                  f"{len(reasons)} re-anchor causes, {switches} switch slots")
            if sum(1 for a in inside if a < clean_at) != switches:
                errors.append(f"re-anchor inside the mark from cycle {start}")
            if switches or reasons:
                if len(inside) != 1:
                    errors.append(f"{len(inside)} re-anchors for the mark from cycle {start}")
                elif not switches and inside[0] != clean_at:
                    errors.append(f"mark from cycle {start}: re-anchor in decision cycle "
                                  f"{inside[0]}, first unmarked window in {clean_at}")
                continue
            # A mark alone: the anchor count holds, and emission goes on with at
            # most one bubble or omission for the step
            alone += 1
            if inside:
                errors.append(f"mark from cycle {start} alone re-anchors in {inside}")
            decided = range(start + SLOT_TO_ITEM, clean_at)
            counts_at = {out[c][13] >> 16 for c in range(start, clean_at + 2)}
            emitted = [row for row in out[decided.start + model.DECISION_TO_OUTPUT:
                                          decided.stop + model.DECISION_TO_OUTPUT] if row[0]]
            slots_in = sum(1 for c in range(start, clean_at - SLOT_TO_ITEM) if stim[c][1])
            from_mark = sum(1 for w in emissions if w["cycle"] in decided and
                            any(w["slots"][j]["stale"]
                                for j in range(max(w["base"] - 4, 0),
                                               min(w["base"] + 5, len(w["slots"])))))
            print(f"  {len(emitted)} samples out for {slots_in} slots, {from_mark} of them from "
                  f"marked windows, anchor count {sorted(counts_at)}")
            if len(counts_at) != 1:
                errors.append(f"mark from cycle {start} alone: anchor count changes")
            if any(row[1] for row in emitted) or len(emitted) < slots_in - 1:
                errors.append(f"mark from cycle {start} alone: emission stops")
            if from_mark == 0:
                errors.append(f"mark from cycle {start} alone: nothing from a marked window")
        if counts is None or counts["stale_held"] == 0:
            errors.append("no re-anchor held by a marked window")
        if meta["case"] == "stale_run" and alone < 2:
            errors.append("marks alone missing")
    if meta["case"] == "switch":
        print(f"switch slots {sum(switch)}")
        if sum(switch) != 4:
            errors.append("switch slots missing")

    # Prediction valid: spoiled by an apply and the hold up to its switch slot,
    # by a new epoch copy a cycle after its load and by a break six cycles
    # after its slot, and cleared by every re-anchor
    spoiled = set(c + 6 for c in breaks)
    pending = False
    for c in range(cycles):
        row = stim[c]
        if reset[c]:
            pending = False
            continue
        if row[13] or pending:
            spoiled.add(c)
        if row[12]:
            pending = False
        elif row[13]:
            pending = True
        if c > 0 and epoch_used[c] != epoch_used[c - 1]:
            spoiled.add(c + 1)
    expect_valid = model.prediction_valid(len(out), reset, anchors, spoiled)
    got_valid = [bool(row[15]) for row in out]
    mismatch = [c for c in range(len(out)) if got_valid[c] != expect_valid[c]]
    print(f"prediction valid in {sum(got_valid)} cycles, {len(anchors)} re-anchors, "
          f"{len(breaks)} breaks")
    if mismatch:
        errors.append(f"prediction valid differs in {len(mismatch)} cycles, first {mismatch[:5]}")
    if meta["case"] == "restart":
        if len(breaks) < 4:
            errors.append("breaks missing")
    if not got_valid[-1]:
        errors.append("prediction not valid at the end")

    # After a switch re-anchor the prediction names the first frame that
    # starts at most 1,000 samples before the slot, from its first valid cycle
    # until the decision reaches that frame's symbol 1, and the next frame from
    # a few cycles later.
    # The slope carries the delay over the lead by up to 72 samples a frame,
    # and frames lie 589,824 samples apart.
    def names(c, start):
        want = epoch_used[c] + start * 65536 + (signed(stim[c][6], 64) >> 24) + (loop_used[c] >> 24)
        return abs(signed((out[c][10] - want) % 2**64, 64)) < 4096 * 65536

    starts = meta.get("switch_starts", [])
    for index, (sw_cycle, d) in enumerate(starts):
        u_sw = model.tx_time(stim[sw_cycle][5], signed(stim[sw_cycle][6], 64), epoch_used[sw_cycle],
                             loop_used[sw_cycle])
        decision = min(c for c in anchors if c >= sw_cycle)
        start = anchor_frames[anchors.index(decision)]
        end = starts[index + 1][0] if index + 1 < len(starts) else cycles
        first = next(c for c in range(decision, end) if got_valid[c])
        leave = next((w["cycle"] for w in emissions
                      if w["cycle"] > decision and w["m"] >= start + model.SYM_LEN), end)
        held = [c for c in range(first, min(leave, end)) if got_valid[c]]
        moved = [c for c in range(leave + 8, end) if got_valid[c]]
        wrong = [c for c in held if not names(c, start)]
        wrong += [c for c in moved if not names(c, start + model.FRAME_LEN)]
        lead = start - (-((-u_sw) >> 16))
        print(f"switch in cycle {sw_cycle}: frame start {lead} samples after its slot, prediction "
              f"valid {first - sw_cycle} cycles later, held {len(held)} cycles"
              + (", then moved" if leave < end else ""))
        if not names(first, start):
            errors.append(f"switch in cycle {sw_cycle}: first valid prediction is not the frame "
                          f"{lead} samples after the switch slot")
        elif wrong:
            errors.append(f"switch in cycle {sw_cycle}: prediction names another frame in "
                          f"{len(wrong)} cycles, first {wrong[:3]}")
        # The built frame start d samples after the slot is taken down to
        # d = -1,000, whatever the backoff
        backoff = stim[sw_cycle][10]
        want = d if d >= -model.ACQ_WINDOW_MAX else d + model.FRAME_LEN
        if lead != want:
            errors.append(f"switch in cycle {sw_cycle}: predicted frame {lead} samples after the "
                          f"slot, case built {d} at backoff {backoff}, expected {want}")

    # Preamble prediction after the last sample: the latest delay carried to
    # the frame start by the slope between the last two checkpoints, which are
    # every 4,096th valid slot after the last reset
    row = stim[-1]
    frame_start = model.predicted_start(m_next, anchor_frames[-1])
    last_reset = max((c for c in range(cycles) if reset[c]), default=-1)
    checkpoints = [signed(stim[c][6], 64) for c in range(last_reset + 1, cycles) if stim[c][1]][::4096]
    slope = 0
    if len(checkpoints) >= 2:
        span = signed(((checkpoints[-1] >> 16) - (checkpoints[-2] >> 16)) & 0xFFFFFFFF, 32)
        slope = min(max(span >> 8, -32768), 32767)
    u_last = model.tx_time(row[5], signed(row[6], 64), epoch_used[-1], loop_used[-1])
    lead = (frame_start - (u_last >> 16)) & 0x1FFFFF
    steps = 0 if lead & 0x100000 else lead >> 5
    extension = (slope * steps) >> 7
    expect_t = (epoch_used[-1] + frame_start * 65536 + (signed(row[6], 64) >> 24)
                + (loop_used[-1] >> 24) + extension) % 2**64
    print(f"preamble prediction: slope {slope} (2^-28 samples per slot), lead {lead} samples, "
          f"extension {extension / 65536:.3f} samples")
    if last[10] != expect_t:
        errors.append(f"preamble time {last[10]:x} expected {expect_t:x}")

    for line in errors[:20]:
        print(line)
    if errors:
        print(f"FAIL: {len(errors)} errors")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
