#!/usr/bin/env python3
"""Places the resampler's skips and omissions of a top-level run from its ephemeris and TX epoch.

Follows the resampler note: u = T - TX_EPOCH - floor(delay to 16 fraction
bits). A skip (bubble) falls on the slot whose ceil(u) repeats the one
before, after the TX index of that value. Where ceil(u) advances by two, the
index in between is late, and it is omitted at once when it lies outside the
FFT window, as sample 0 of a symbol does.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref.ephem import read_eph  # noqa: E402

T_ONE = 1 << 16
FRAME = 589824
SYMBOL = 4608


def read_regs(path):
    writes = []
    for line in pathlib.Path(path).read_text().splitlines():
        cycle, name, value = line.split()
        if name == "RESET":
            sys.exit("resamp_skips: block resets are not handled")
        writes.append((int(cycle), name, int(value)))
    return writes


def settings(writes):
    low = high = 0
    enable = disable = None
    for cycle, name, value in writes:
        if name == "TX_EPOCH_LO":
            low = value
        elif name == "TX_EPOCH_HI":
            high = value
        elif name == "CTRL":
            if value & 1 and enable is None:
                enable = cycle + 1
            elif not value & 1 and enable is not None:
                disable = cycle + 1
    epoch = (high << 32) | low
    if epoch >> 63:
        epoch -= 1 << 64
    return epoch, enable, disable


def skips(run):
    writes = read_regs(run / "regs.txt")
    epoch, enable, disable = settings(writes)
    eph = read_eph(run / "eph.txt")
    cycles = np.arange(enable, disable, dtype=np.int64)
    t = cycles * T_ONE
    delay = eph.delay(t.astype(float))
    valid = ~np.isnan(delay)
    cycles, t, delay = cycles[valid], t[valid], delay[valid]
    u = t - epoch - np.floor(delay * T_ONE).astype(np.int64)
    ceil_u = -((-u) // T_ONE)
    step = ceil_u[1:] - ceil_u[:-1]
    repeat = np.nonzero(step == 0)[0] + 1
    jump = np.nonzero(step == 2)[0] + 1
    return ([(int(cycles[k]), int(ceil_u[k])) for k in repeat],
            [(int(cycles[k]), int(ceil_u[k]) - 1) for k in jump])


def position(m):
    return m // FRAME, (m % FRAME) // SYMBOL, m % SYMBOL


def status(run):
    values = {}
    for line in (run / "status.txt").read_text().splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", type=pathlib.Path)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--kind", choices=("skip", "omit"), default="skip")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    skipped, omitted = skips(args.run)
    found = skipped if args.kind == "skip" else omitted
    boundary_sample = SYMBOL - 1 if args.kind == "skip" else 0
    on_boundary = []
    for cycle, m in found:
        frame, symbol, sample = position(m)
        if args.list:
            print(f"{args.kind} at cycle {cycle}, TX sample {m}: frame {frame} symbol {symbol} sample {sample}")
        if sample == boundary_sample and 0 <= frame < args.frames:
            on_boundary.append((cycle, frame, symbol))
    failures = []
    for cycle, frame, symbol in on_boundary:
        if args.kind == "skip":
            print(f"bubble at cycle {cycle} between frame {frame} symbol {symbol} sample 4607 and the next sample 0")
        else:
            print(f"omission at cycle {cycle} of frame {frame} symbol {symbol} sample 0")
    if not on_boundary:
        failures.append(f"no {args.kind} falls on a symbol boundary of a transmitted frame")

    seen = status(args.run)
    counted, other = ("RS_SKIP_COUNT", "RS_OMIT_COUNT") if args.kind == "skip" else ("RS_OMIT_COUNT", "RS_SKIP_COUNT")
    if abs(seen[counted] - len(found)) > 1:
        failures.append(f"{counted} {seen[counted]}, placed {len(found)}")
    if skipped and omitted:
        failures.append("the delay both grows and shrinks in this run")
    for name in (other, "RS_WINDOW_ERROR_COUNT"):
        if seen[name] != 0:
            failures.append(f"{name} {seen[name]}, expected 0")
    print(f"{args.kind} placed {len(found)}, {counted} {seen[counted]}")
    for text in failures:
        print("FAIL", text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
