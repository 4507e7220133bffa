#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from cupref import config, tx  # noqa: E402
from cupref import waveform as wf  # noqa: E402


def write_samples(path, samples):
    pairs = np.column_stack([samples.real, samples.imag])
    with open(path, "w") as f:
        for start in range(0, len(pairs), 1 << 16):
            chunk = pairs[start:start + (1 << 16)]
            f.write("".join("%.9e %.9e\n" % (i, q) for i, q in chunk))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    args = parser.parse_args()

    cfg = config.with_defaults(config.read(args.case))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    frames = int(cfg["frames"])
    mods = config.as_list(cfg["mods"])
    roots = config.as_list(cfg["zc_root"], int)
    for m in mods:
        if m not in wf.MODULATIONS:
            sys.exit(f"unknown modulation {m}")
    sent = tx.transmit(frames, mods, roots, int(cfg["seed"]))

    # test-only preamble-like symbols
    decoy_rng = np.random.default_rng(int(cfg["seed"]) + 1000)
    for item in config.as_list(cfg["decoy"].replace("none", "")):
        frame, symbol, gain_db = item.split(":")
        frame, symbol = int(frame), int(symbol)
        if not (0 <= frame < frames and 1 <= symbol < wf.SYMS_PER_FRAME):
            sys.exit(f"decoy {item} is not a data symbol of a transmitted frame")
        sent[frame].grid[symbol] = tx.decoy_grid(decoy_rng, float(gain_db))

    write_samples(out / "tx.txt", np.concatenate([f.samples() for f in sent]))
    np.savez_compressed(
        out / "tx_bits.npz",
        bits=np.stack([f.bits for f in sent]),
        bits_per_bin=np.array([wf.BITS_PER_BIN[f.modulation] for f in sent]),
        data_bins=np.array([wf.data_bins(s).size for s in range(1, wf.SYMS_PER_FRAME)]),
    )
    np.savez_compressed(
        out / "tx_syms.npz",
        grid=np.stack([f.grid for f in sent]),
        data=np.stack([f.data for f in sent]),
        modulation=np.array([wf.MOD_CODE[f.modulation] for f in sent]),
        zc_root=np.array([f.root for f in sent]),
    )
    config.write(out / "case.cfg", cfg)


if __name__ == "__main__":
    main()
