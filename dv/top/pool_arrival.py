#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

import numpy as np

LIMIT = 1.0 / 16.0
FRAMES_MIN = 12


def main():
    parser = argparse.ArgumentParser(description="Pooled MET_ARRIVAL error of several top-level runs")
    parser.add_argument("runs", nargs="+", type=pathlib.Path)
    parser.add_argument("--frames", type=int, default=FRAMES_MIN)
    args = parser.parse_args()

    errors = []
    failures = []
    for run in args.runs:
        path = run / "report.json"
        if not path.exists():
            failures.append(f"{run.name}: no report")
            continue
        report = json.loads(path.read_text())
        arrival = report.get("arrival") or {}
        prefix = report.get("prefix") or {}
        if not arrival.get("errors"):
            failures.append(f"{run.name}: no arrival figure")
        if prefix.get("outside", 1) != 0:
            failures.append(f"{run.name}: windows outside the prefix or no prefix figure")
        errors += arrival.get("errors") or []
        print(f"{run.name}: {len(arrival.get('errors') or [])} frames, "
              f"windows outside {prefix.get('outside')}, min margin {prefix.get('min_margin')}")

    errors = np.array(errors)
    if errors.size:
        rms = float(np.sqrt(np.mean(errors ** 2)))
        print(f"pooled: {errors.size} frames, RMS {rms:.4f} samples, mean {np.mean(errors):.4f}, "
              f"worst {np.max(np.abs(errors)):.4f}, limit {LIMIT:.4f}")
        if rms > LIMIT:
            failures.append(f"pooled RMS {rms:.4f} samples over the limit")
    if errors.size < args.frames:
        failures.append(f"{errors.size} frames pooled, {args.frames} needed")
    for line in failures:
        print("FAIL", line)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
