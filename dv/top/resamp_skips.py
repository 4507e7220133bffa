#!/usr/bin/env python3
"""Places the resampler's skips of a top-level run from its ephemeris and TX epoch.

Follows the resampler note: u = T - TX_EPOCH - floor(delay to 16 fraction
bits), a skip (bubble) falls on the slot whose ceil(u) repeats the one
before, and the TX index before the bubble is that repeated value.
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
    repeat = np.nonzero(ceil_u[1:] == ceil_u[:-1])[0] + 1
    return [(int(cycles[k]), int(ceil_u[k])) for k in repeat]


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
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    found = skips(args.run)
    on_boundary = []
    for cycle, m in found:
        frame, symbol, sample = position(m)
        if args.list:
            print(f"skip at cycle {cycle} after TX sample {m}: frame {frame} symbol {symbol} sample {sample}")
        if sample == SYMBOL - 1 and 0 <= frame < args.frames:
            on_boundary.append((cycle, frame, symbol))
    failures = []
    for cycle, frame, symbol in on_boundary:
        print(f"bubble at cycle {cycle} between frame {frame} symbol {symbol} sample 4607 and the next sample 0")
    if not on_boundary:
        failures.append("no skip falls on a symbol boundary of a transmitted frame")

    seen = status(args.run)
    if abs(seen["RS_SKIP_COUNT"] - len(found)) > 1:
        failures.append(f"RS_SKIP_COUNT {seen['RS_SKIP_COUNT']}, skips placed {len(found)}")
    for name in ("RS_OMIT_COUNT", "RS_WINDOW_ERROR_COUNT"):
        if seen[name] != 0:
            failures.append(f"{name} {seen[name]} with the delay only growing")
    print(f"skips placed {len(found)}, RS_SKIP_COUNT {seen['RS_SKIP_COUNT']}")
    for text in failures:
        print("FAIL", text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
