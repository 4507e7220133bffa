#!/usr/bin/env python3
"""Compare one chain's LLR packets of two runs, as the testbench sums them in llr_sum.txt."""
import argparse
import pathlib
import sys


def packets(folder, chain):
    path = pathlib.Path(folder) / "llr_sum.txt"
    if not path.exists():
        sys.exit(f"{path} is missing")
    rows = [line.split() for line in path.read_text().splitlines() if line.strip()]
    return [row[1:] for row in rows if int(row[0]) == chain]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reference")
    parser.add_argument("run")
    parser.add_argument("--chain", type=int, default=0)
    args = parser.parse_args()
    want = packets(args.reference, args.chain)
    seen = packets(args.run, args.chain)
    if not want:
        sys.exit(f"no packet of chain {args.chain} in the reference run")
    for n, (a, b) in enumerate(zip(want, seen)):
        if a != b:
            sys.exit(f"packet {n} of chain {args.chain} differs: frame {b[0]} symbol {b[1]} "
                     f"cycles {b[2]}-{b[3]}, reference frame {a[0]} symbol {a[1]} cycles {a[2]}-{a[3]}")
    if len(want) != len(seen):
        sys.exit(f"{len(seen)} packets of chain {args.chain}, {len(want)} in the reference run")
    print(f"chain {args.chain}: {len(seen)} packets equal in data, TUSER and cycle")


if __name__ == "__main__":
    main()
