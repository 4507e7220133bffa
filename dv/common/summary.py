"""Count test results and fail on any unexpected failure or missing result."""
import pathlib
import sys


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
    print(f"known failures: {len(expected)}")
    print(f"{len(passed)} passed, {len(failed) + len(missing)} failed")
    sys.exit(1 if failed or missing or not names else 0)


if __name__ == "__main__":
    main()
