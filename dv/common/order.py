"""Print test names longest first, by the CPU seconds of a times file."""
import pathlib
import sys


def main():
    times = {}
    path = pathlib.Path(sys.argv[1])
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    names = sys.argv[2:]
    # Unmeasured top-level tests lead, because they are the longest kind, and
    # unmeasured unit tests close the list
    unknown_top = [name for name in names if name not in times and name.startswith("top_")]
    unknown_unit = [name for name in names if name not in times and not name.startswith("top_")]
    known = sorted((name for name in names if name in times), key=lambda name: -times[name])
    print(" ".join(unknown_top + known + unknown_unit))


if __name__ == "__main__":
    main()
