"""Apply each mutant to a copy of the tree and run its test against the copy."""
import argparse
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

import equiv

COPIED = ["rtl", "dv", "tools", "doc", "sw", "Makefile"]
TIME_LIMIT_S = 1200
LOG_TAIL_BYTES = 1 << 16


class JobSlots:
    """Job slots of the calling make's pool, so that the runner shares it.

    Without a pool, the thread count alone limits the jobs. With one, the
    first job runs on the slot that make gave this recipe and every further
    job takes a token from the pool's named pipe and returns it.
    """

    def __init__(self):
        self.pipe = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                self.pipe = os.open(word.split(":", 1)[1], os.O_RDWR)
        self.own = threading.Lock()

    def run(self, function, *args):
        if self.pipe is None:
            return function(*args)
        if self.own.acquire(blocking=False):
            try:
                return function(*args)
            finally:
                self.own.release()
        token = os.read(self.pipe, 1)
        try:
            return function(*args)
        finally:
            os.write(self.pipe, token)


SLOTS = JobSlots()


def export(rev, root, work):
    """Unpack the tree of one commit, so that edits in the working tree stay out."""
    source = work / f"source-{rev}"
    if source.exists():
        shutil.rmtree(source)
    source.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", rev] + COPIED, cwd=root,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(source)], input=archive, check=True)
    return source


def copy_tree(root, copy, items):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in items:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item)
        else:
            shutil.copy(source, copy / item)


def locate(row, root):
    """Line index that the row mutates and the count of lines with its text."""
    path = root / row["file"]
    if not path.exists():
        return None, 0
    lines = path.read_text().splitlines()
    # The drawn line may have moved; take the nearest line with the same text
    recorded = int(row["line"]) - 1
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, 0
    return min(matches, key=lambda n: abs(n - recorded)), len(matches)


def prepare(row, root, copy, items):
    index, _ = locate(row, root)
    if index is None:
        return None
    copy_tree(root, copy, items)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return index + 1


def builds(copy):
    """Whether the whole block elaborates without error. Slang does this in half a CPU second, where a
    Verilator lint took 14, which was most of the runner's time."""
    result = subprocess.run(["slang", "--quiet", "--top", "cup_rx_top", "-f", "rtl/sim.f"],
                            cwd=copy, capture_output=True, text=True)
    return result.returncode == 0


def run_test(copy, test):
    """Run one test in a copy: ok, fail, time limit or no result."""
    # Run make in its own process group, so that a time-out stops the simulator too
    # The copies share one model cache, which is keyed by the sources, so a
    # mutant never runs a model of another tree
    cache = copy.parent.resolve() / "sim-cache"
    process = subprocess.Popen(["make", "--no-print-directory", "BUILD=build", f"SIM_CACHE={cache}", test],
                               cwd=copy, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        process.wait(timeout=TIME_LIMIT_S)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "time limit"
    results = copy / "build" / "test"
    if (results / f"{test}.ok").exists():
        return "ok"
    if (results / f"{test}.fail").exists():
        return "fail"
    return "no result"


def test_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def save_log(source, work, name):
    """Keep the end of a test or proof log beside the verdicts once its copy is gone.

    A mutant can make a test print without end (one log reached 1.5 GB), so
    only the last LOG_TAIL_BYTES are kept.
    """
    if source.exists():
        logs = work / "logs"
        logs.mkdir(exist_ok=True)
        with open(source, "rb") as handle:
            handle.seek(max(0, source.stat().st_size - LOG_TAIL_BYTES))
            (logs / name).write_bytes(handle.read())


def check(row, root, work):
    copy = work / "check" / row["id"]
    line = prepare(row, root, copy, ["rtl"])
    if line is None:
        return "line gone"
    where = f"applied at line {line}"
    if line != int(row["line"]):
        where += f" (table says {row['line']})"
    # A repeated text can send a moved row to the wrong copy, so these rows are checked by eye
    copies = locate(row, root)[1]
    if copies > 1:
        where += f", one of {copies} lines with this text"
    if not builds(copy):
        where += ", does not build"
    shutil.rmtree(copy)
    return where


def verdict(row, root, work, baseline, keep):
    """Kill or survival of one row, with the survivor's proof, on a copy deleted afterwards."""
    if baseline[row["test"]] != "ok":
        return f"no verdict (test gives '{baseline[row['test']]}' without the mutant)"
    copy = work / row["id"]
    if prepare(row, root, copy, COPIED) is None:
        return "line gone"
    if not builds(copy):
        result = "does not build"
    else:
        result = run_test(copy, row["test"])
        save_log(copy / "build" / "test" / f"{row['test']}.log", work, f"{row['id']}.log")
        result = {"ok": "survived", "fail": "killed",
                  "time limit": "no verdict (time limit)"}.get(result, "no verdict (no result)")
    if not keep:
        shutil.rmtree(copy)

    # A survivor with an equivalence proof counts only if the proof passes today
    if result == "survived" and equiv.has_proof(row):
        result = f"survived, {equiv.prove(row, root, work)}"
        save_log(work / "equiv" / row["id"] / "eqy.log", work, f"{row['id']}.eqy.log")
        if not keep:
            shutil.rmtree(work / "equiv" / row["id"], ignore_errors=True)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--units", default="", help="space-separated units, all if empty")
    parser.add_argument("--ids", default="", help="space-separated row ids, all if empty")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--rev", default="", help="take the tree of this commit, not the working tree")
    parser.add_argument("--check", action="store_true",
                        help="only apply and build each row, run no test")
    parser.add_argument("--times", default="dv/common/test_times.txt")
    parser.add_argument("--keep", action="store_true",
                        help="keep each mutated copy, its build and its proof folder")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    work = root / args.work
    work.mkdir(parents=True, exist_ok=True)
    if args.rev:
        root = export(args.rev, root, work)
    units = set(args.units.split())
    ids = set(args.ids.split())
    rows = [r for r in csv.DictReader(open(args.table))
            if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]

    # CHECK MODE
    if args.check:
        with ThreadPoolExecutor(args.jobs) as pool:
            results = list(pool.map(lambda r: check(r, root, work), rows))
        for row, result in zip(rows, results):
            print(f"{row['id']} {row['unit']} {row['file']}: {result}")
        sys.exit(0 if all(r.startswith("applied") and "build" not in r for r in results) else 1)

    # Each test must pass on the unmutated tree before a failure can count as a kill
    tests = sorted({r["test"] for r in rows})
    clean = work / "clean"
    copy_tree(root, clean, COPIED)
    with ThreadPoolExecutor(args.jobs) as pool:
        baseline = dict(zip(tests, pool.map(lambda t: SLOTS.run(run_test, clean, t), tests)))
    for test in tests:
        save_log(clean / "build" / "test" / f"{test}.log", work, f"clean-{test}.log")
    if not args.keep:
        shutil.rmtree(clean)

    # Rows with a proof start first, then rows by the CPU time of their test
    times = test_times(pathlib.Path(args.times))
    order = sorted(range(len(rows)),
                   key=lambda n: (not equiv.has_proof(rows[n]), -times.get(rows[n]["test"], 0.0)))
    with ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda n: SLOTS.run(verdict, rows[n], root, work, baseline, args.keep), order)
        verdicts = [None] * len(rows)
        for n, result in zip(order, results):
            verdicts[n] = result
    if args.rev and not args.keep:
        shutil.rmtree(root)
    waived = {}
    for line in pathlib.Path(args.waived).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            waived[name] = reason.strip()
    good = 0
    for row, result in zip(rows, verdicts):
        good += result == "survived, proved equivalent"
        if result == "survived" and row["id"] in waived:
            result = f"survived, waived: {waived[row['id']]}"
            good += 1
        else:
            good += result == "killed"
        print(f"{row['id']} {row['unit']} {row['kind']} {row['file']}:{row['line']} "
              f"{row['test']}: {result}", flush=True)
    print(f"{good} passed, {len(rows) - good} failed")
    sys.exit(0 if rows and good == len(rows) else 1)


if __name__ == "__main__":
    main()
