#!/usr/bin/env python3
"""Hard decisions of every delivered LLR of chain 0 against the transmitted bits of its frame."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import config  # noqa: E402
from cupref.files import read_llr, unpack_llrs, unpack_tuser  # noqa: E402


def symbols(folder):
    """Yield (frame, symbol, LLRs) of every whole packet of chain 0 in llr.txt."""
    path = folder / "llr.txt"
    if not path.exists():
        sys.exit(f"{path} is missing")
    llrs = []
    for _, tdata, tuser, last, chain in read_llr(path):
        if chain != 0:
            continue
        fields = unpack_tuser(tuser)
        llrs.extend(unpack_llrs(tdata)[:fields["count"]])
        if last:
            yield fields["frame"], fields["symbol"], np.array(llrs)
            llrs = []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run")
    parser.add_argument("--max-ber", type=float, default=0.0,
                        help="bit error ratio allowed over every delivered symbol")
    args = parser.parse_args()
    folder = pathlib.Path(args.run)
    sent = np.load(folder / "tx_bits.npz")
    bits, bits_per_bin, data_bins = sent["bits"], sent["bits_per_bin"], sent["data_bins"]
    frame_base = int(config.read(folder / "case.cfg").get("frame_base", "0"))
    checked = errors = 0
    per_frame = {}
    worst = None
    for block_frame, symbol, llrs in symbols(folder):
        frame = (block_frame - frame_base) % 65536
        if frame >= bits.shape[0]:
            continue
        want = bits[frame, symbol - 1, :data_bins[symbol - 1], :bits_per_bin[frame]].reshape(-1)
        if llrs.size != want.size:
            sys.exit(f"frame {frame} symbol {symbol}: {llrs.size} LLRs, {want.size} bits sent")
        # a positive LLR favours 0, and zero decides nothing
        wrong = int(np.count_nonzero(np.where(want == 0, llrs <= 0, llrs >= 0)))
        checked += want.size
        errors += wrong
        count = per_frame.setdefault(frame, [0, 0, 0])
        count[0] += 1
        count[1] += want.size
        count[2] += wrong
        if wrong and (worst is None or wrong > worst[2]):
            worst = (frame, symbol, wrong)
    for frame, (count, total, wrong) in sorted(per_frame.items()):
        print(f"frame {frame}: {count} symbols, {total} bits, {wrong} wrong")
    if checked == 0:
        sys.exit("no LLR of a transmitted frame was delivered")
    ber = errors / checked
    if worst:
        print(f"most errors in frame {worst[0]} symbol {worst[1]}: {worst[2]}")
    if ber > args.max_ber:
        sys.exit(f"bit error ratio {ber:.3g} over {checked} bits, limit {args.max_ber:g}")
    print(f"bit error ratio {ber:.3g} over {checked} bits")


if __name__ == "__main__":
    main()
