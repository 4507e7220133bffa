#!/usr/bin/env python3
"""Outcome of two runs of one case: chain 0's counters and the symbols delivered per frame."""
import argparse
import pathlib
import sys

COUNTERS = ("RS_ANCHOR_COUNT", "RS_WINDOW_ERROR_COUNT", "LLR_SYMBOL_COUNT", "LLR_DROP_COUNT",
            "LOCK_LOST_COUNT", "ACQ_FAIL_COUNT", "ACQ_SUCCESS_COUNT", "IN_DROP_COUNT",
            "IN_GAP_COUNT", "TB_LLR_MISSING")
# Shown only: they depend on where in a window the re-anchor falls, and a
# window cut by it belongs to a symbol that the cut frame loses anyway
SHOWN = ("FFT_DISCARD_COUNT", "RS_SKIP_COUNT", "RS_OMIT_COUNT")


def counters(folder):
    path = folder / "status.txt"
    if not path.exists():
        sys.exit(f"{path} is missing")
    return dict(line.split()[:2] for line in path.read_text().splitlines() if line.strip())


def delivered(folder):
    path = folder / "llr_sum.txt"
    if not path.exists():
        sys.exit(f"{path} is missing")
    frames = {}
    for line in path.read_text().splitlines():
        chain, frame, symbol = (int(word) for word in line.split()[:3])
        if chain == 0:
            frames.setdefault(frame, set()).add(symbol)
    return frames


def ranges(symbols):
    """Symbols as first-last ranges, for the report."""
    parts, run = [], []
    for symbol in sorted(symbols):
        if run and symbol != run[-1] + 1:
            parts.append(f"{run[0]}-{run[-1]}" if len(run) > 1 else f"{run[0]}")
            run = []
        run.append(symbol)
    if run:
        parts.append(f"{run[0]}-{run[-1]}" if len(run) > 1 else f"{run[0]}")
    return ",".join(parts) or "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reference")
    parser.add_argument("run")
    args = parser.parse_args()
    reference, run = pathlib.Path(args.reference), pathlib.Path(args.run)
    problems = []
    want, seen = counters(reference), counters(run)
    for name in COUNTERS:
        if want.get(name) != seen.get(name):
            problems.append(f"{name} {seen.get(name)}, reference {want.get(name)}")
        else:
            print(f"{name} {seen.get(name)}")
    for name in SHOWN:
        print(f"{name} {seen.get(name)}, reference {want.get(name)} (not compared)")
    want, seen = delivered(reference), delivered(run)
    for frame in sorted(set(want) | set(seen)):
        a, b = want.get(frame, set()), seen.get(frame, set())
        if a != b:
            problems.append(f"frame {frame}: symbols {ranges(b)} delivered, reference {ranges(a)}")
        else:
            print(f"frame {frame}: symbols {ranges(b)}")
    for problem in problems:
        print(problem)
    if problems:
        sys.exit(f"{len(problems)} differences from {reference}")


if __name__ == "__main__":
    main()
