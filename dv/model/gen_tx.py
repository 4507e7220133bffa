#!/usr/bin/env python3
import argparse
import pathlib
import sys
import zipfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from cupref import config, profile, tx  # noqa: E402
from cupref import waveform as wf  # noqa: E402


def write_samples(path, samples):
    pairs = np.column_stack([samples.real, samples.imag])
    with open(path, "w") as f:
        for start in range(0, len(pairs), 1 << 16):
            chunk = pairs[start:start + (1 << 16)]
            f.write(("%.9e %.9e\n" * len(chunk)) % tuple(chunk.ravel().tolist()))


def save_arrays(path, **arrays):
    """An .npz file at the fastest compression level, because the default level took most of the
    generator's time after the sample text."""
    with zipfile.ZipFile(path, "w", compression=zipfile.ZIP_DEFLATED, compresslevel=1) as archive:
        for name, array in arrays.items():
            with archive.open(f"{name}.npy", "w", force_zip64=True) as member:
                np.lib.format.write_array(member, np.asanyarray(array), allow_pickle=False)


# Tap sets of the channel's links, with the testbench's defaults
LINK_TAPS = (("taps", "0:0:0"), ("sat2_taps", None), ("beam_taps", "0:0:90,30:-6:200"))


def parse_taps(spec):
    """'delay:gain_db:phase_deg,...' as (delay, complex gain) pairs."""
    taps = []
    for item in config.as_list(spec.replace(",", " ")):
        fields = [float(v) for v in item.split(":")] + [0.0, 0.0]
        taps.append((fields[0], 10 ** (fields[1] / 20) * np.exp(1j * np.deg2rad(fields[2]))))
    return taps


def link_first_path(taps, backoff, threshold):
    """First path of a link relative to the TX grid, from the noiseless profile of a window placed B samples
    ahead of it.

    A path earlier than -B lies before a window placed on the TX grid, and a tap later than 512 - B after
    its prefix, where the chain never puts them after acquiring on the first path. Such a link has its
    profile taken with every tap moved by whole samples to put the earliest at 0, and the move is taken off
    the result.
    """
    earliest = min(delay for delay, _ in taps)
    latest = max(delay for delay, _ in taps)
    shift = 0
    if earliest < -backoff:
        shift = int(np.ceil(-earliest))
    elif latest > wf.CP_LEN - backoff:
        shift = -int(np.floor(earliest))
    found = profile.truth_first_path([(delay + shift, gain) for delay, gain in taps], backoff, threshold)
    return None if found is None else found - shift


def first_paths(cfg):
    """Truth of each link's first path relative to the TX grid, from its noiseless profile."""
    backoff = config.as_list(cfg["backoff"], int)[0]
    threshold = int(cfg.get("prof_threshold", "0x1000"), 0)
    out = {}
    for key, default in LINK_TAPS:
        spec = cfg.get(key, default if default is not None else cfg.get("taps", "0:0:0"))
        found = link_first_path(parse_taps(spec), backoff, threshold)
        if found is None:
            sys.exit(f"{key} {spec} has no kept tap in its noiseless profile")
        out[f"{key}_first_path"] = f"{found:.6f}"
    return out


def write_stream(cfg, out, suffix=""):
    """TX samples, bits and symbols of one satellite's frames, the file names ending in suffix."""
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

    write_samples(out / f"tx{suffix}.txt", np.concatenate([f.samples() for f in sent]))
    save_arrays(
        out / f"tx_bits{suffix}.npz",
        bits=np.stack([f.bits for f in sent]),
        bits_per_bin=np.array([wf.BITS_PER_BIN[f.modulation] for f in sent]),
        data_bins=np.array([wf.data_bins(s).size for s in range(1, wf.SYMS_PER_FRAME)]),
    )
    save_arrays(
        out / f"tx_syms{suffix}.npz",
        grid=np.stack([f.grid for f in sent]),
        data=np.stack([f.data for f in sent]),
        modulation=np.array([wf.MOD_CODE[f.modulation] for f in sent]),
        zc_root=np.array([f.root for f in sent]),
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out")
    args = parser.parse_args()

    cfg = config.with_defaults(config.read(args.case))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    write_stream(cfg, out)
    cfg.update(first_paths(cfg))

    # satellite B, received by chain 1
    if config.chains(cfg) == 2:
        view = config.chain_view(cfg, 1)
        write_stream(view, out, "_b")
        spec = view.get("taps", "0:0:0")
        found = link_first_path(parse_taps(spec), config.as_list(view["backoff"], int)[0],
                                int(view.get("prof_threshold", "0x1000"), 0))
        if found is None:
            sys.exit(f"satb_taps {spec} has no kept tap in its noiseless profile")
        cfg["satb_taps_first_path"] = f"{found:.6f}"
    elif config.chains(cfg) != 1:
        sys.exit(f"chains {cfg['chains']}: the build has one or two receive chains")
    config.write(out / "case.cfg", cfg)


if __name__ == "__main__":
    main()
