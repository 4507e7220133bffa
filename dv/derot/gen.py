"""Write cycle-by-cycle stimulus files for the derotator testbench."""
import argparse
import json
import pathlib

import numpy as np

PHASE_MOD = 1 << 48
FS = 400e6
FFT_LEN = 16384


def rand64(rng):
    return int(rng.integers(0, 1 << 32)) << 32 | int(rng.integers(0, 1 << 32))


def fcw_of(freq_hz):
    return int(round(freq_hz / FS * PHASE_MOD))


def tone(rng, bin_in, bin_fcw, amplitude, loop_part):
    """Coherent tone in, NCO on a bin, so the output tone also sits on a bin."""
    lead = 40
    count = lead + 2 * FFT_LEN
    rows = []
    fcw_total = (bin_fcw * (PHASE_MOD // FFT_LEN)) % PHASE_MOD
    for cycle in range(count):
        n = cycle - lead
        x = amplitude * np.exp(2j * np.pi * bin_in * n / FFT_LEN)
        rows.append(dict(
            rst=0 if cycle < 4 else 1,
            valid=1 if cycle >= 8 else 0,
            gap=0,
            i=int(np.round(x.real)), q=int(np.round(x.imag)),
            t=(0x1234_0000_0000 + cycle) << 16,
            fcw=(fcw_total - loop_part) % PHASE_MOD,
            delay=rand64(rng),
            loop=loop_part % PHASE_MOD,
            load=1 if cycle == 8 else 0,
            value=0,
            update=1 if cycle == 6 else 0,
            sw=0,
        ))
    meta = dict(case="tone", lead=lead, fft_len=FFT_LEN, bin_in=bin_in, bin_fcw=bin_fcw,
                amplitude=amplitude)
    return rows, meta


def traffic(rng, count, resets, first_reset=4, switch_rate=0.001):
    """Random data, FCW steps and ramps over the full range, gaps, holes, loads, switch
    slots, loop updates and resets."""
    rows = []
    fcw = fcw_of(470e3)
    loop = 0
    rate = fcw_of(6e3) // 4000
    reset_left = 0
    for cycle in range(count):
        event = rng.random()
        update = 1 if rng.random() < 0.003 else 0
        if event < 0.002:
            fcw = int(rng.integers(0, PHASE_MOD))
        elif event < 0.006:
            fcw = fcw_of(rng.uniform(-700e3, 700e3))
        elif event < 0.010:
            loop = fcw_of(rng.uniform(-30e3, 30e3))
            update = 1
        else:
            fcw += rate * int(rng.integers(0, 3))
        kind = rng.random()
        if kind < 0.3:
            i, q = (int(v) for v in rng.choice([-32768, 32767, -32767, 32766], 2))
        else:
            i, q = (int(v) for v in rng.integers(-20000, 20001, 2))
        valid = 1 if rng.random() > 0.1 else 0
        gap = 1 if valid and rng.random() < 0.05 else 0
        if gap:
            i, q = 0, 0
        if cycle < first_reset:
            rst = 0
        elif resets and reset_left > 0:
            rst = 0
            reset_left -= 1
        elif resets and rng.random() < 0.0008:
            rst = 0
            reset_left = int(rng.integers(0, 6))
        else:
            rst = 1
        rows.append(dict(
            rst=rst, valid=valid, gap=gap, i=i, q=q,
            t=rand64(rng),
            fcw=fcw % PHASE_MOD,
            delay=rand64(rng),
            loop=loop % PHASE_MOD,
            load=1 if rng.random() < 0.002 else 0,
            value=int(rng.integers(0, PHASE_MOD)),
            update=update,
            sw=1 if rng.random() < switch_rate else 0,
        ))
    # Switch slots that meet an update, and switch slots with a load
    for cycle in range(500, count, 7919):
        rows[cycle]["sw"] = 1
        rows[cycle]["update"] = 1
        rows[cycle + 1000]["sw"] = 1
        rows[cycle + 1000]["load"] = 1
    # An access in the first cycle after a reset ends, and a load on it
    if resets:
        for cycle in range(1, count):
            if rows[cycle - 1]["rst"] == 0 and rows[cycle]["rst"] == 1:
                rows[cycle]["valid"] = 1
    return rows, dict(case="traffic")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=["tone", "tone_high", "random", "reset",
                                                         "short_reset"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.case == "tone":
        # 611 kHz NCO, tone at +2.4 MHz after mixing
        rows, meta = tone(rng, bin_in=25 + 100, bin_fcw=25, amplitude=16000.0, loop_part=12345)
    elif args.case == "tone_high":
        # NCO at -0.4 fs, far beyond the Doppler range
        rows, meta = tone(rng, bin_in=-6554 + 1234, bin_fcw=-6554, amplitude=16000.0,
                          loop_part=-987654321)
    elif args.case == "random":
        rows, meta = traffic(rng, 60000, resets=False)
    elif args.case == "short_reset":
        # two reset cycles from the random start state, and dense switch flags
        # on valid and invalid slots ahead of the resets in traffic
        rows, meta = traffic(rng, 30000, resets=True, first_reset=2, switch_rate=0.05)
    else:
        rows, meta = traffic(rng, 60000, resets=True)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    keys = ["rst", "valid", "gap", "i", "q", "t", "fcw", "delay", "loop", "load", "value",
            "update", "sw"]
    widths = dict(i=16, q=16, t=64, fcw=48, delay=64, loop=48, value=48)
    with open(out / "stim.txt", "w") as handle:
        for row in rows:
            words = []
            for key in keys:
                value = row[key] % (1 << widths.get(key, 1))
                words.append(f"{value:x}")
            handle.write(" ".join(words) + "\n")
    (out / "meta.json").write_text(json.dumps(meta))


if __name__ == "__main__":
    main()
