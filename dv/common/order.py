"""Print test names longest first, by the CPU seconds of a times file."""
import pathlib
import sys

# A coverage run in Verilator takes about this many times the simulator's CPU
# time, which stands in for a coverage test that has not been measured yet
COVERAGE_FACTOR = 3.0
COVERAGE_PREFIX = "cov-"


def main():
    times = {}
    path = pathlib.Path(sys.argv[1])
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    names = sys.argv[2:]
    for name in names:
        base = name.removeprefix(COVERAGE_PREFIX)
        if name not in times and name != base and base in times:
            times[name] = COVERAGE_FACTOR * times[base]

    # Unmeasured top-level tests lead, because they are the longest kind, and
    # unmeasured unit tests close the list
    def is_top(name):
        return name.removeprefix(COVERAGE_PREFIX).startswith("top_")

    unknown_top = [name for name in names if name not in times and is_top(name)]
    unknown_unit = [name for name in names if name not in times and not is_top(name)]
    known = sorted((name for name in names if name in times), key=lambda name: -times[name])
    print(" ".join(unknown_top + known + unknown_unit))


if __name__ == "__main__":
    main()
