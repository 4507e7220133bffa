"""Apply each mutant to a copy of the tree and run its test against the copy."""
import argparse
import csv
import pathlib
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

COPIED = ["rtl", "dv", "tools", "Makefile"]
TIME_LIMIT_S = 1200


def prepare(row, root, work):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item)
        else:
            shutil.copy(source, copy / item)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # The drawn line may have moved; take the nearest line with the same text
    recorded = int(row["line"]) - 1
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    index = min(matches, key=lambda n: abs(n - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy


def verdict(row, root, work):
    copy = prepare(row, root, work)
    if copy is None:
        return "line gone"
    build = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "cup_rx_top", "-f", "rtl/sim.f"],
        cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        return "does not build"
    try:
        subprocess.run(["make", "--no-print-directory", "BUILD=build", row["test"]],
                       cwd=copy, capture_output=True, text=True, timeout=TIME_LIMIT_S)
    except subprocess.TimeoutExpired:
        return "no verdict (time limit)"
    results = copy / "build" / "test"
    if (results / f"{row['test']}.ok").exists():
        return "survived"
    if (results / f"{row['test']}.fail").exists():
        return "killed"
    return "no verdict (no result)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--units", default="", help="space-separated units, all if empty")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    work = root / args.work
    units = set(args.units.split())
    rows = [r for r in csv.DictReader(open(args.table))
            if not units or r["unit"] in units]
    with ThreadPoolExecutor(args.jobs) as pool:
        verdicts = list(pool.map(lambda r: verdict(r, root, work), rows))
    waived = {}
    for line in pathlib.Path(args.waived).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            waived[name] = reason.strip()
    good = 0
    for row, result in zip(rows, verdicts):
        if result == "survived" and row["id"] in waived:
            result = f"survived, waived: {waived[row['id']]}"
            good += 1
        else:
            good += result == "killed"
        print(f"{row['id']} {row['unit']} {row['kind']} {row['file']}:{row['line']} "
              f"{row['test']}: {result}")
    print(f"{good} passed, {len(rows) - good} failed")
    sys.exit(0 if rows and good == len(rows) else 1)


if __name__ == "__main__":
    main()
