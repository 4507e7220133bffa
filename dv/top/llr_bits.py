#!/usr/bin/env python3
"""Hard decisions of every delivered LLR of chain 0 against the transmitted bits of its frame."""
import argparse
import pathlib
import sys

import numpy as np


def case_value(folder, key, default):
    for line in (folder / "case.cfg").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 2 and words[0] == key:
            return words[1]
    return default


def signed6(word, slot):
    value = (word >> (6 * slot)) & 0x3F
    return value - 64 if value & 0x20 else value


def symbols(folder):
    """Yield (frame, symbol, LLRs) of every whole packet of chain 0 in llr.txt."""
    path = folder / "llr.txt"
    if not path.exists():
        sys.exit(f"{path} is missing")
    llrs = []
    with path.open() as lines:
        for line in lines:
            _, data, user, last, chain = line.split()
            if int(chain) != 0:
                continue
            data = int(data, 16)
            user = int(user, 16)
            count = ((user >> 26) & 0x7) + 1
            llrs.extend(signed6(data, slot) for slot in range(count))
            if int(last):
                yield (user >> 7) & 0xFFFF, user & 0x7F, np.array(llrs)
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
    frame_base = int(case_value(folder, "frame_base", "0"))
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
