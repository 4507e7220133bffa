"""Behavioral model of the resampler, written from the unit note."""
import numpy as np

FRAME_LEN = 589824
SYM_LEN = 4608
CP_LEN = 512
ANCHOR_LEAD = 64
PROTECT = 32
ACQ_WINDOW_MAX = 1000  # widest acquisition gate: reach of the first prediction before the slot
SLOT_TO_DECISION = 7  # port cycle of a slot to its decision cycle
DECISION_TO_OUTPUT = 15
STEP_MIN = 1 << 15  # a valid slot's T step outside [0.5, 1.5] samples is a break
STEP_MAX = 3 << 15
DIVISION = 44  # re-anchor decision to the division's last cycle
PREDICTION_DELAY = 6  # frame start to the extended prediction
WINDOW = 9  # slots that one decision's interpolation can read


def tx_time(t, delay, epoch, loop):
    """u = T - epoch - delay - delay_loop in 2^-16 samples, delays truncated."""
    return (t - epoch - (delay >> 24) - (loop >> 24))


def effective(rows):
    """Epoch and loop correction that each cycle's slot uses.

    rows hold rst, valid, epoch, loop, update, sw and apply per cycle. The loop
    copy takes an update and is cleared by a switch slot. The epoch copy follows
    the input on reset, on an invalid slot and on a switch slot. From the cycle
    after a switch apply up to its switch slot, updates and invalid slots change
    neither copy.
    """
    epochs, loops = [], []
    epoch, loop, pending = 0, 0, False
    for row in rows:
        if row["rst"] == 0:
            loop = 0
        elif row["update"] and not pending:
            loop = row["loop"]
        elif row["sw"]:
            loop = 0
        if row["rst"] == 0 or row["sw"] or (not row["valid"] and not pending):
            epoch = row["epoch"]
        if row["rst"] == 0 or row["sw"]:
            pending = False
        elif row.get("apply"):
            pending = True
        epochs.append(epoch)
        loops.append(loop)
    return epochs, loops


def rx_time(u, offset, m):
    """Receive time of TX sample m from a slot with TX time u and E + delay + L = offset."""
    t = u + offset
    return t + ((m << 16) - u)


def split(m):
    return (m // FRAME_LEN) % 65536, (m % FRAME_LEN) // SYM_LEN, m % SYM_LEN


def in_window(m, entries):
    frame, symbol, sample = split(m)
    backoff = entries[(m // FRAME_LEN) & 1]
    if symbol == 0 and sample < PROTECT:
        return True
    return CP_LEN - backoff <= sample < SYM_LEN - backoff


def run(slots, shadow, entries):
    """slots: list of dict(n, u, cycle, anchor, pulse, switch, marked) for surviving valid
    slots in order. A slot with anchor set (an anchor pulse or a switch slot) re-anchors on
    itself, and pulse marks an anchor pulse alone. A slot whose window holds a marked slot
    does not re-anchor, unless it is a switch slot: a pending request, an anchor mark and a
    lag outside [-2, 2] leave a re-anchor for the first unmarked window. Every other action
    of a marked window (waiting, emitting, skipping, omitting) is as without the mark.

    shadow(cycle) gives the backoff that a commit in that cycle copies into
    entries[frame & 1]. Returns emissions and counts. Each emission: m, base (slot index), mu (2^-16),
    disc, commit, cycle (decision cycle).
    """
    emissions = []
    anchor_cycles = []
    anchor_frames = []  # frame that each re-anchor predicts first
    counts = dict(skip=0, omit=0, anchor=0, window_error=0, held=0, stale_held=0)
    lost = []  # window samples dropped by a window error
    last_frame = None
    state = "wait"
    anchor_req = True
    m_next = None
    disc = False
    for index, slot in enumerate(slots):
        next_pulse = index + 1 < len(slots) and slots[index + 1].get("pulse", False)
        if slot.get("reset_before"):
            state, anchor_req, m_next, disc = "wait", True, None, False
            last_frame = None
            counts = dict(skip=0, omit=0, anchor=0, window_error=0, held=0, stale_held=0)
        if slot.get("restart_before"):
            state, anchor_req = "wait", True
        if slot.get("anchor"):
            anchor_req = True
        marked = slot.get("marked") and not slot.get("switch")
        u = slot["u"]
        ceil_u = -((-u) >> 16)
        mu = (ceil_u << 16) - u

        def emit(m, use_prev):
            nonlocal disc, last_frame
            # The first emitted sample of each frame commits
            commit = disc or m // FRAME_LEN != last_frame
            last_frame = m // FRAME_LEN
            if commit:
                entries[(m // FRAME_LEN) & 1] = shadow(slot["cycle"])
            emissions.append(dict(m=m, base=slot["n"] - (1 if use_prev else 0), mu=mu,
                                  disc=disc, commit=commit, cycle=slot["cycle"]))
            disc = False

        if anchor_req and marked:
            counts["stale_held"] += 1
            continue
        if anchor_req:
            anchor_req = False
            m_next = ceil_u + ANCHOR_LEAD
            state, disc = "wait", True
            counts["anchor"] += 1
            anchor_cycles.append(slot["cycle"])
            anchor_frames.append(predicted_frame(u))
            continue
        lag = m_next - ceil_u
        if state == "wait" and lag > 0:
            continue
        if marked and (lag > 2 or lag < -2):
            anchor_req = True
            counts["stale_held"] += 1
            continue
        if state == "wait":
            state = "run"
        if (lag > 2 or lag < -2) and next_pulse:
            counts["held"] += 1  # the next slot re-anchors
        elif lag > 2 or lag < -2:
            m_next = ceil_u + ANCHOR_LEAD
            state, disc = "wait", True
            counts["anchor"] += 1
            anchor_cycles.append(slot["cycle"])
            anchor_frames.append(predicted_frame(u))
        elif lag > 0:
            counts["skip"] += 1
        elif lag == 0:
            emit(m_next, False)
            m_next += 1
        elif lag == -1:
            if not in_window(m_next, entries):
                counts["omit"] += 1
                emit(m_next + 1, False)
                m_next += 2
            else:
                emit(m_next, True)
                m_next += 1
        elif in_window(m_next, entries) and next_pulse:
            counts["held"] += 1  # the next slot re-anchors
        else:
            if in_window(m_next, entries):
                counts["window_error"] += 1
                lost.append(m_next)
                emit(m_next + 1, True)
                m_next += 2
            elif not in_window(m_next + 1, entries):
                counts["omit"] += 2
                emit(m_next + 2, False)
                m_next += 3
            else:
                counts["omit"] += 1
                emit(m_next + 1, True)
                m_next += 2
    return emissions, counts, m_next, lost, anchor_cycles, anchor_frames


def predicted_frame(u):
    """TX index of the frame that the prediction names after a re-anchor on a slot with TX time u.

    It is the first frame that starts at most ACQ_WINDOW_MAX samples before ceil(u), whatever
    the backoff, and the prediction stays on it until the decision reaches that frame's
    symbol 1.
    """
    c = -((-u) >> 16)
    return -((ACQ_WINDOW_MAX - c) // FRAME_LEN) * FRAME_LEN


def predicted_start(m_next, first):
    """Frame start that the prediction names with next TX index m_next after a re-anchor that
    predicted the frame starting at first."""
    if m_next < first + SYM_LEN:
        return first
    return (m_next // FRAME_LEN + 1) * FRAME_LEN


def is_break(t_step):
    return not STEP_MIN <= t_step <= STEP_MAX


def prediction_valid(cycles, reset, anchors, spoiled):
    """o_preamble_valid per cycle.

    anchors: decision cycles of the re-anchors; spoiled: cycles in which an
    apply, the switch hold, a new epoch or a break spoils the prediction.
    The internal flag falls after a spoiled or re-anchor cycle and rises after
    the last cycle of a division that no spoil met, and the output is high
    once the flag has been high for PREDICTION_DELAY cycles.
    """
    anchors = set(anchors)
    flag = [False] * cycles
    current = False
    valid = False
    done_at = None
    for c in range(cycles):
        flag[c] = valid
        if reset[c]:
            current, valid, done_at = False, False, None
            continue
        if c in spoiled:
            current = False
        elif c in anchors:
            current = True
        if c in spoiled or c in anchors:
            valid = False
        elif c == done_at:
            valid = current
        if c in anchors:
            done_at = c + DIVISION
    out = [False] * cycles
    for c in range(cycles):
        out[c] = all(flag[k] for k in range(max(c - PREDICTION_DELAY, 0), c + 1)) and \
            c >= PREDICTION_DELAY
    return out


def farrow(coef, samples, base, mu):
    """Interpolate at base + mu from x[base-3 .. base+4] with the specified table."""
    window = samples[base - 3:base + 5]
    x = mu / 65536.0
    taps = sum(coef[k] * x**k for k in range(len(coef)))
    return np.dot(taps, window)
