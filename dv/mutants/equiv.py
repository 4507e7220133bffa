"""Prove a surviving mutant equivalent to the design it was drawn from."""
import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

import run

TIME_LIMIT_S = 900


def proof_config(row):
    return pathlib.Path(__file__).parent / "equiv" / f"{row['id']}.eqy"


def has_proof(row):
    return proof_config(row).exists()


def prove(row, root, work):
    """Run the row's equivalence check on a clean and a mutated copy of rtl/."""
    config = proof_config(row)
    if not config.exists():
        return "no proof"
    folder = work / "equiv" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    run.copy_tree(root, folder / "gold", ["rtl"])
    if run.prepare(row, root, folder / "gate", ["rtl"]) is None:
        return "line gone"
    shutil.copy(config, folder / config.name)
    try:
        result = subprocess.run(["eqy", "-f", config.name], cwd=folder,
                                capture_output=True, text=True, timeout=TIME_LIMIT_S)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    return "proved equivalent" if result.returncode == 0 else "proof failed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--rev", default="", help="take the tree of this commit, not the working tree")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    work = root / args.work
    work.mkdir(parents=True, exist_ok=True)
    if args.rev:
        root = run.export(args.rev, root, work)
    rows = [r for r in csv.DictReader(open(args.table)) if r["id"] in args.ids]
    results = [prove(row, root, work) for row in rows]
    for row, result in zip(rows, results):
        print(f"{row['id']} {row['unit']} {row['file']}: {result}")
    sys.exit(0 if rows and all(r == "proved equivalent" for r in results) else 1)


if __name__ == "__main__":
    main()
