"""Choose the coverage tests of make ci from the per-test data of a full coverage run."""
import argparse
import collections
import pathlib
import subprocess
import sys
import tempfile

import report


def is_rtl(name):
    return name.startswith("rtl/") and not name.startswith("rtl/macros/")


def test_items(dats):
    """Points present in a test's model and points it reaches, as one set."""
    with tempfile.TemporaryDirectory() as folder:
        info = pathlib.Path(folder) / "test.info"
        subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(d) for d in dats],
                       check=True, stdout=subprocess.DEVNULL)
        lines = report.read_lines(info)
    branches, points = report.read_points([str(d) for d in dats])

    items = set()
    for name, counts in lines.items():
        if is_rtl(name):
            for number, count in counts.items():
                items.add(("line", name, number))
                if count:
                    items.add(("line hit", name, number))
    for name, arms in branches.items():
        if is_rtl(name):
            for key, count in arms.items():
                items.add(("branch", name) + key)
                if count:
                    items.add(("branch hit", name) + key)
    for key, (count, _) in points.items():
        items.add(("point",) + key)
        if count:
            items.add(("point hit",) + key)
    return items


def read_time(path):
    """Start time and CPU seconds of a test, from its time file."""
    fields = path.read_text().split()
    if len(fields) != 3:
        sys.exit(f"unreadable time file {path}")
    wall, user, system = (float(x) for x in fields)
    return path.stat().st_mtime - wall, user + system


def read_builds(folder):
    """CPU seconds of each model build and the test that ran it."""
    builds = {}
    for path in sorted(folder.glob("*.cpu")):
        fields = path.read_text().split()
        if len(fields) != 3:
            sys.exit(f"unreadable build record {path}")
        builds[path.stem] = (fields[0], float(fields[1]) + float(fields[2]))
    return builds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage", type=pathlib.Path, help="folder of the full coverage run")
    parser.add_argument("--keep", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    run = args.coverage / "run" / "test"
    models = {}
    for line in (args.coverage / "models.txt").read_text().splitlines():
        if line.strip():
            test, model = line.split()
            models[test] = model
    builds = read_builds(args.coverage / "obj")
    keep = {line.split()[0] for line in args.keep.read_text().splitlines()
            if line.strip() and not line.startswith("#")}

    # A test without a passing run of its own is never left out
    measured = [t for t in args.tests if (run / f"{t}.ok").exists()]
    unmeasured = [t for t in args.tests if t not in measured]
    if not measured:
        sys.exit(f"no passing coverage test in {run}")

    # RUN COSTS
    start, cost, items = {}, {}, {}
    for test in measured:
        start[test], cost[test] = read_time(run / f"{test}.time")
        dats = sorted((args.coverage / "dat").glob(f"{test}.*.dat"))
        items[test] = test_items(dats) if dats else set()
        if dats and test not in models:
            sys.exit(f"no model recorded for {test}")

    # A model with a build record is paid once by whichever test needs it
    # first. Without one, the build is part of the time of the test that ran
    # it, which then goes with every test of that model.
    build_cost, builder = {}, {}
    for model in sorted({models[t] for t in measured if items[t]}):
        if model in builds:
            first, seconds = builds[model]
            build_cost[model] = seconds
            if first in cost:
                cost[first] = max(cost[first] - seconds, 0.0)
        else:
            users = [t for t in args.tests if models.get(t) == model]
            first = min(users, key=lambda t: start.get(t, float("inf")))
            if first in measured:
                builder[model] = first

    def needs(test):
        """The test and the test that carries its model's build."""
        first = builder.get(models.get(test))
        return {test, first} if first else {test}

    # GREEDY CHOICE
    # Points present in a model count as well as points reached, so that the
    # chosen tests build every file and instance of the full run and the
    # report keeps the same totals
    wanted = set().union(*items.values())
    chosen = {t for t in measured if t in keep}
    chosen |= set().union(set(), *(needs(t) for t in chosen))
    covered = set().union(set(), *(items[t] for t in chosen))
    built = {models[t] for t in chosen if items[t]}

    def price(test):
        extra = 0.0 if models[test] in built else build_cost.get(models[test], 0.0)
        return sum(cost[t] for t in needs(test) - chosen) + extra

    while covered != wanted:
        candidates = [t for t in measured if t not in chosen and items[t] - covered]
        best = min(candidates, key=lambda t: (price(t) / len(items[t] - covered), t))
        for test in needs(best):
            chosen.add(test)
            covered |= items[test]
        built.add(models[best])

    # Tests made redundant by later choices leave again, dearest first
    for test in sorted(chosen, key=lambda t: (-cost[t], t)):
        rest = chosen - {test}
        if test in keep or any(test in needs(t) for t in rest):
            continue
        if set().union(set(), *(items[t] for t in rest)) == wanted:
            chosen = rest

    # SUMMARY
    used = {models[t] for t in chosen if items[t]}
    full_cpu = sum(cost.values()) + sum(build_cost.values())
    chosen_cpu = sum(cost[t] for t in chosen) + sum(build_cost.get(m, 0.0) for m in used)
    dropped = [t for t in measured if t not in chosen]
    by_kind = collections.Counter(item[0] for item in wanted)
    print(f"tests: {len(chosen)} of {len(measured)} measured chosen, "
          f"models: {len(used)} of {len(build_cost) + len(builder)}")
    print(f"CPU seconds of the measured tests: {full_cpu:.0f}, of those chosen: {chosen_cpu:.0f}")
    print("points: " + ", ".join(f"{kind} {by_kind[kind]}" for kind in sorted(by_kind)))
    if unmeasured:
        print(f"{len(unmeasured)} tests without a passing run, kept: " + " ".join(unmeasured))

    lines = [
        "# Generated by dv/coverage/choose.py (make coverage-select) from the per-test data",
        "# of a full coverage run. The tests below reach no line, branch or cover point",
        "# that the other tests miss, so make coverage leaves them out unless COV_SET=full.",
        f"# CPU seconds of the {len(measured)} tests measured: {full_cpu:.0f} in all, "
        f"{chosen_cpu:.0f} for the {len(chosen)} chosen.",
    ]
    if unmeasured:
        lines.append(f"# {len(unmeasured)} tests had no passing run and are kept.")
    lines.append("COV_DROPPED := \\")
    lines += [f"  {t} \\" for t in dropped]
    lines.append("")
    args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
