"""Count test results and fail on any unexpected failure or missing result."""
import pathlib
import sys


def write_times(result_dir, names):
    """Per-test wall and CPU seconds, longest first, into times.txt."""
    rows = []
    for name in names:
        path = result_dir / f"{name}.time"
        fields = path.read_text().split() if path.exists() else []
        if len(fields) == 3:
            wall, user, system = (float(field) for field in fields)
            rows.append((name, user + system, wall))
    if not rows:
        return
    rows.sort(key=lambda row: -row[1])
    lines = [f"{name} {cpu:.1f} {wall:.1f}" for name, cpu, wall in rows]
    (result_dir / "times.txt").write_text("\n".join(lines) + "\n")
    cpu_total = sum(row[1] for row in rows)
    wall_total = sum(row[2] for row in rows)
    print(f"time of {len(rows)} tests: {cpu_total:.0f} CPU seconds, {wall_total:.0f} s wall summed, "
          f"longest {rows[0][0]} ({rows[0][1]:.0f} CPU seconds)")


def main():
    result_dir = pathlib.Path(sys.argv[1])
    known = {}
    for line in pathlib.Path(sys.argv[2]).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    names = sys.argv[3:]
    passed, failed, expected, missing = [], [], [], []
    for name in names:
        if (result_dir / f"{name}.ok").exists():
            passed.append(name)
        elif (result_dir / f"{name}.fail").exists():
            (expected if name in known else failed).append(name)
        else:
            missing.append(name)
    for name in expected:
        print(f"known failure {name}: {known[name]}")
    for name in passed:
        if name in known:
            print(f"listed as known failure but passed: {name}")
    for name in failed:
        print(f"FAILED {name}")
    for name in missing:
        print(f"FAILED {name}: no result")
    if not names:
        print("no tests were run")
    write_times(result_dir, names)
    print(f"known failures: {len(expected)}")
    print(f"{len(passed)} passed, {len(failed) + len(missing)} failed")
    sys.exit(1 if failed or missing or not names else 0)


if __name__ == "__main__":
    main()
