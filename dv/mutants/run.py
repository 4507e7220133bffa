"""Apply each mutant to a copy of the tree and run its test against it."""
import argparse
import csv
import pathlib
import shutil
import subprocess
import sys


def run_one(row, root, work):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ["rtl", "dv", "tools", "Makefile"]:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item)
        else:
            shutil.copy(source, copy / item)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    result = subprocess.run(["make", "--no-print-directory", "BUILD=build",
                             row["test"]], cwd=copy, capture_output=True,
                            text=True)
    log = copy / "build" / "test" / f"{row['test']}.log"
    text = log.read_text() if log.exists() else ""
    if (copy / "build" / "test" / f"{row['test']}.ok").exists():
        return "survived"
    if "WATCHDOG" in text or "Error" in text or "error" in text.lower():
        if "%Error" in text and "Exiting due to" in text and "Assertion" not in text:
            return "build error"
        return "killed"
    return "no verdict: " + result.stdout[-200:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--units", default="")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    work = root / args.work
    units = set(args.units.split()) if args.units else None
    rows = [r for r in csv.DictReader(open(args.table))
            if units is None or r["unit"] in units]
    failed = 0
    for row in rows:
        verdict = run_one(row, root, work)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
        if verdict != "killed":
            failed += 1
    print(f"{len(rows) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
