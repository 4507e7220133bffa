"""Write cycle-by-cycle stimulus files for the resampler testbench."""
import argparse
import json
import pathlib

import numpy as np

import model

TONES = 40
BAND = 0.39


def signal(rng, band):
    freqs = rng.uniform(-band, band, TONES)
    phases = rng.uniform(0, 2 * np.pi, TONES)
    amp = 8000.0 / np.sqrt(TONES)
    return dict(freqs=freqs.tolist(), phases=phases.tolist(), amp=amp)


def evaluate(sig, tau):
    tau = np.asarray(tau, dtype=float)
    out = np.zeros(tau.shape, dtype=complex)
    for f, p in zip(sig["freqs"], sig["phases"]):
        out += sig["amp"] * np.exp(1j * (2 * np.pi * f * tau + p))
    return out


def scenario(case, rng):
    """Per-cycle controls of each case."""
    p = dict(cycles=60000, t_rate=0, delay0=1234.25, rate=23e-6, curve=0.0, valid_p=1.0,
             gap_p=0.0, resets=[], anchors=[], loop_steps=[], epoch_steps=[], backoff=[128, 128],
             backoff_switch=None, align=None, band=BAND, start_index=None, switches=[],
             delay_steps=[], holes=[], step_cycle=None, applies=[], lost=[], switch_starts=[],
             t_jumps=[], stale=[])
    if case == "values":
        p.update(t_rate=3, rate=23e-6, cycles=50000)
    elif case == "insert_boundary":
        p.update(t_rate=3, rate=-23e-6, cycles=40000, align="insert")
    elif case == "skip_boundary":
        p.update(t_rate=-3, rate=23e-6, cycles=40000, align="skip")
    elif case == "insert_late_window":
        p.update(t_rate=3, rate=-23e-6, cycles=40000, align="insert_window")
    elif case == "sign_change":
        # delay rate +46 ppm at the start, -46 ppm at the end, zero at the middle
        p.update(cycles=120000, rate=46e-6, curve=-46e-6 / 60000, t_rate=0)
    elif case == "anchor":
        p.update(cycles=60000, t_rate=2, rate=23e-6, anchors=[15000, 15001, 40000],
                 loop_steps=[(22000, int(500.3 * 2**40)), (30000, int(-1.6 * 2**40)),
                             (50000, int(0.9 * 2**40))],
                 epoch_steps=[(39990, 7 * 65536 + 12345)], holes=[39990], backoff=[100, 300],
                 backoff_switch=25000, align="frame")
    elif case == "window_error":
        # timing-loop steps of about -1.7 samples: the read point runs ahead by
        # two samples at once, inside a window as often as not
        p.update(cycles=60000, t_rate=1, rate=23e-6,
                 loop_steps=[(15000, int(-1.6 * 2**40)), (23500, int(-1.7 * 2**40)),
                             (31700, int(-1.8 * 2**40)), (40900, int(-1.6 * 2**40)),
                             (52300, int(-1.7 * 2**40))])
    elif case == "window_error_frame":
        # a timing-loop step of -2 samples lands on sample 0 of a frame, which is
        # a window sample; the backoff changes for that frame
        p.update(cycles=40000, t_rate=0, rate=0.0, loop_steps=[(20000, int(-2.0 * 2**40))],
                 backoff=[100, 300], backoff_switch=15000, align="frame_error", step_cycle=20000)
    elif case == "switch":
        # switch slots: with an epoch and delay step, with a loop update in the same
        # cycle, on an invalid slot, with an epoch step back; loop updates between
        p.update(cycles=90000, t_rate=2, rate=23e-6,
                 loop_steps=[(8000, int(0.7 * 2**40)), (30000, int(-0.4 * 2**40)),
                             (35000, int(0.25 * 2**40)), (60000, int(1.3 * 2**40))],
                 switches=[20000, 35000, 50000, 71234],
                 epoch_steps=[(19960, 3 * 4608 * 65536 + 777), (71200, -2000 * 65536)],
                 delay_steps=[(20000, 1234.5), (50000, -3.25), (71234, 0.5)],
                 holes=[50000], anchors=[45000])
    elif case == "anchor_step":
        # an acquisition result of -117.3 samples with its anchor pulse one cycle
        # later; a satellite switch applied 30 cycles ahead of its flagged slot,
        # the loops presenting their cleared state and the register file the new
        # epoch meanwhile, invalid slots in between, and a 1.3 ms delay step on
        # the flagged slot; a second acquisition of +85.6 samples after it
        loop_acq = int(-117.3 * 2**40)
        loop_track = int(0.3 * 2**40)
        p.update(cycles=60000, t_rate=2, rate=23e-6,
                 loop_steps=[(10000, loop_acq), (15000, loop_track),
                             (29971, -(loop_acq + loop_track)), (40000, int(85.6 * 2**40))],
                 anchors=[10001, 40001], applies=[29970],
                 epoch_steps=[(29971, 5 * 589824 * 65536 + 4321)], holes=[29980, 29981, 29990],
                 switches=[30000], delay_steps=[(30000, 520000.4)], align="frame")
    elif case == "acq_small_step":
        # acquisition results of -1.99, -2 and -4.51 samples, each with its
        # anchor pulse one cycle later, so the base before the marked slot sees
        # the step
        p.update(cycles=60000, t_rate=2, rate=23e-6,
                 loop_steps=[(12000, int(-1.99 * 2**40)), (33000, int(-3.99 * 2**40)),
                             (45000, int(-8.5 * 2**40))],
                 anchors=[12001, 33001, 45001])
    elif case == "switch_frame_start":
        # switches whose new epoch puts a frame start d samples after the
        # switch slot: inside the anchor lead, before and after the prediction
        # is ready, and before the slot by up to 1,000 samples
        starts = [0, 10, 40, 150, 400, -5, -300, -416, -417, -1000]
        at = [10000 * (k + 1) for k in range(len(starts))]
        p.update(cycles=10000 * (len(starts) + 1), t_rate=2, rate=23e-6, backoff=[32, 32],
                 switches=at, switch_starts=list(zip(at, starts)),
                 delay_steps=[(20000, 37.25), (40000, -12.5), (60000, 3.0), (80000, -4.75)])
    elif case == "switch_frame_start_backoff":
        # the same at backoff 480, where the window starts 32 samples into
        # symbol 0, after the first sample for some of these frames
        starts = [0, 10, 31, 32, 40, 400, -5, -100]
        at = [10000 * (k + 1) for k in range(len(starts))]
        p.update(cycles=10000 * (len(starts) + 1), t_rate=2, rate=23e-6, backoff=[480, 480],
                 switches=at, switch_starts=list(zip(at, starts)),
                 delay_steps=[(20000, 37.25), (50000, -12.5), (70000, 3.0)])
    elif case.startswith("switch_frame_reach_"):
        # switches whose slot lies 161 to 1,500 samples after a frame start of
        # the new epoch, at the backoff in the case name: the frame is taken up
        # to 1,000 samples before the slot
        backoff = int(case.rsplit("_", 1)[1])
        starts = [-161, -195, -500, -750, -999, -1000, -1001, -1064, -1500]
        at = [10000 * (k + 1) for k in range(len(starts))]
        p.update(cycles=10000 * (len(starts) + 1), t_rate=2, rate=23e-6,
                 backoff=[backoff, backoff], switches=at, switch_starts=list(zip(at, starts)),
                 delay_steps=[(20000, 37.25), (50000, -12.5), (70000, 3.0)])
    elif case == "negative_index":
        # TX index negative at the anchor, crossing zero (the epoch) during the run
        p.update(cycles=60000, t_rate=1, rate=23e-6, start_index=-20000)
    elif case == "restart":
        # an enable of three slots, 60 lost slots, then the stream; later lost
        # slots: 2,000, 500 with a new epoch among them, and one
        p.update(cycles=45000, t_rate=1, rate=23e-6,
                 lost=[(7, 60), (15000, 2000), (25000, 500), (32000, 1)],
                 epoch_steps=[(25100, 3 * 589824 * 65536 + 999)], backoff=[150, 150])
    elif case == "stale":
        # Marked slots carry the delay of the old time line. An enable into a
        # mark; an epoch load of 0.05 tau in the run that steps the delay by
        # 5.2 samples; a mark without a step of T; an anchor pulse inside a
        # mark; and a switch slot right after one.
        p.update(cycles=62000, t_rate=2, rate=23e-6,
                 t_jumps=[(15000, 838861), (40000, 1000)],
                 delay_steps=[(4, 3.0), (15000, 5.2), (30000, 0.3), (40000, -1.0), (50000, 0.7)],
                 stale=[(4, 300, -3.0), (15000, 500, -5.2), (30000, 200, -0.3),
                        (40000, 400, 1.0), (49900, 100, -0.7)],
                 anchors=[40100], switches=[50000])
    elif case == "stale_run":
        # Marks in the run with a T step that the stream continues across:
        # +0.4 and -0.4 samples, each with the delay unchanged, and +0.4 with a
        # 4-sample delay step inside the mark that takes the lag out of [-2, 2]
        p.update(cycles=60000, t_rate=2, rate=23e-6,
                 t_jumps=[(15000, 0.4), (30000, -0.4), (45000, 0.4)],
                 delay_steps=[(45100, 4.0)],
                 stale=[(15000, 300, 0.0), (30000, 300, 0.0), (45000, 300, 0.0)])
    elif case == "reset":
        p.update(cycles=60000, t_rate=-2, rate=-23e-6, valid_p=0.9, gap_p=0.02,
                 resets=[(12000, 3), (12500, 1), (30000, 5)], anchors=[45000], backoff=[200, 200])
    return p


def build(case, seed):
    rng = np.random.default_rng(seed)
    p = scenario(case, rng)
    sig = signal(rng, p["band"])
    cycles = p["cycles"]
    valid = rng.random(cycles) < p["valid_p"]
    valid[:4] = False
    for cycle in p["holes"]:
        valid[cycle] = False
    rst = np.ones(cycles, dtype=int)
    rst[:4] = 0
    for start, length in p["resets"]:
        rst[start:start + length] = 0
        valid[start + length] = True
    # Lost slots are invalid and let T run on, as when the input is stopped
    lost = np.zeros(cycles, dtype=bool)
    for start, length in p["lost"]:
        valid[start:start + length] = False
        lost[start:start + length] = True
    gap = valid & (rng.random(cycles) < p["gap_p"])
    # T advances on valid and lost slots only
    t0 = (0x0000_0123_4567 << 16) + 0x3A5C
    step = 65536 + p["t_rate"]
    t = t0 + step * np.cumsum((valid | lost).astype(np.int64)).astype(object)
    for cycle, samples in p["t_jumps"]:
        t[cycle:] += int(round(samples * 65536))
    k = np.arange(cycles, dtype=float)
    delay = p["delay0"] + p["rate"] * k + 0.5 * p["curve"] * k**2
    for cycle, value in p["delay_steps"]:
        delay[cycle:] += value
    delay_q = [int(round(d * 2**40)) for d in delay]
    # A marked slot is fed the old line's delay, the signal follows the true one
    stale = np.zeros(cycles, dtype=int)
    fed_q = list(delay_q)
    for start, length, offset in p["stale"]:
        stale[start:start + length] = 1
        for c in range(start, start + length):
            fed_q[c] = delay_q[c] + int(round(offset * 2**40))
    loop = np.zeros(cycles, dtype=object)
    for cycle, value in p["loop_steps"]:
        loop[cycle:] += value
    epoch0 = 0x0000_0100_0000 << 16
    if p["start_index"] is not None:
        epoch0 = int(t0) - int(round(p["delay0"] * 65536)) - p["start_index"] * 65536
    epoch = np.full(cycles, epoch0, dtype=object)
    for cycle, value in p["epoch_steps"]:
        epoch[cycle:] += value
    anchor = np.zeros(cycles, dtype=int)
    for cycle in p["anchors"]:
        anchor[cycle] = 1
    sw = np.zeros(cycles, dtype=int)
    for cycle in p["switches"]:
        sw[cycle] = 1
    apply = np.zeros(cycles, dtype=int)
    for cycle in p["applies"]:
        apply[cycle] = 1
    # The loop word is offered with an update on each step
    update = np.zeros(cycles, dtype=int)
    update[5] = 1
    for cycle, _ in p["loop_steps"]:
        update[cycle] = 1

    def held():
        rows = [dict(rst=int(rst[c]), valid=bool(valid[c]), epoch=int(epoch[c]),
                     loop=int(loop[c]), update=int(update[c]), sw=int(sw[c]),
                     apply=int(apply[c]))
                for c in range(cycles)]
        return model.effective(rows)

    epoch_used, loop_used = held()
    u = np.array([model.tx_time(int(t[c]), delay_q[c], epoch_used[c], loop_used[c])
                  for c in range(cycles)], dtype=object)
    if p["align"]:
        ceil_u = np.array([-((-int(x)) >> 16) for x in u], dtype=object)
        first = 300
        diffs = [int(ceil_u[c] - ceil_u[c - 1]) for c in range(first, cycles)]
        shift = 0
        if p["align"] in ("insert", "insert_window"):
            index = first + diffs.index(2)
            late = int(ceil_u[index]) - 1
            target = late - late % model.SYM_LEN
            if (target % model.FRAME_LEN) // model.SYM_LEN == 0:
                target -= model.SYM_LEN
            if p["align"] == "insert_window":
                target -= 1000  # late sample 1000 samples into a window
            shift = late - target
        elif p["align"] == "skip":
            index = first + diffs.index(0)
            c = int(ceil_u[index])
            target = (c + 1) - (c + 1) % model.SYM_LEN - 1
            shift = c - target
        elif p["align"] == "frame":
            c = int(ceil_u[20000])
            target = c - c % model.FRAME_LEN
            shift = c - target
        elif p["align"] == "frame_error":
            # the step slot reads two samples past a frame start
            c = int(ceil_u[p["step_cycle"]])
            shift = (c - 2) % model.FRAME_LEN
        epoch = epoch + shift * 65536
        u = u - shift * 65536
        epoch_used = [e + shift * 65536 for e in epoch_used]
    # A switch's epoch step that puts a frame start d samples after its slot
    for cycle, d in p["switch_starts"]:
        ceil_sw = -((-int(u[cycle])) >> 16)
        shift = (ceil_sw + d) % model.FRAME_LEN
        epoch[cycle:] += shift * 65536
        u[cycle:] -= shift * 65536
        epoch_used = epoch_used[:cycle] + [e + shift * 65536 for e in epoch_used[cycle:]]
    tau = np.array([float(int(x)) / 65536.0 for x in u]) \
        + np.array([(dq % (1 << 24)) / 2.0**40 for dq in delay_q]) \
        + np.array([(int(lp) % (1 << 24)) / 2.0**40 for lp in loop_used])
    x = evaluate(sig, tau)
    rows = []
    for c in range(cycles):
        xi, xq = (0, 0) if gap[c] else (int(round(x[c].real)), int(round(x[c].imag)))
        b = p["backoff"][1] if p["backoff_switch"] and c >= p["backoff_switch"] else p["backoff"][0]
        rows.append([int(rst[c]), int(valid[c]), int(gap[c]), xi % 65536, xq % 65536,
                     int(t[c]) % 2**64, fed_q[c] % 2**64, int(epoch[c]) % 2**64,
                     int(loop[c]) % 2**64, int(anchor[c]), b, int(update[c]), int(sw[c]),
                     int(apply[c]), int(stale[c])])
    meta = dict(case=case, signal=sig, backoff=p["backoff"], switch_starts=p["switch_starts"])
    return rows, meta


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rows, meta = build(args.case, args.seed)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as handle:
        for row in rows:
            handle.write(" ".join(f"{v:x}" for v in row) + "\n")
    (out / "meta.json").write_text(json.dumps(meta))


if __name__ == "__main__":
    main()
