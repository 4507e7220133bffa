"""Summarize merged Verilator coverage over the RTL, per file and per unit."""
import argparse
import collections
import pathlib
import re
import sys

# Point kinds that are one arm of a decision; "block" is straight-line code
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

def read_lines(path):
    files = collections.defaultdict(dict)
    name = None
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            name = line[3:]
        elif line.startswith("DA:") and name:
            number, count = (int(x) for x in line[3:].split(",")[:2])
            files[name][number] = files[name].get(number, 0) + count
    return files


def read_points(paths):
    """Branch arms per file and user cover points, merged over instances and tests."""
    branches = collections.defaultdict(dict)
    points = collections.OrderedDict()
    for path in paths:
        test = pathlib.Path(path).name.split(".")[0]
        for line in pathlib.Path(path).read_text(errors="replace").splitlines():
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("' ", 1)
            count = int(count)
            fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", body))
            kind = fields.get("t")
            if kind in ("line", "branch") and fields.get("o") in BRANCH_KINDS:
                key = (int(fields["l"]), fields["n"], fields["o"])
                arms = branches[fields["f"]]
                arms[key] = arms.get(key, 0) + count
            elif kind == "user":
                module = fields.get("page", "").split("/")[-1]
                point = points.setdefault((module, fields.get("o", "?")), [0, set()])
                point[0] += count
                if count:
                    point[1].add(test)
    return branches, points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table(rows, header):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in rows:
        out.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    out.append(rule)
    return "\n".join(out)


def unit_of(name):
    parts = pathlib.PurePosixPath(name).parts
    return parts[1] if len(parts) > 2 else "top"


def listed_sources(path):
    """RTL files of a file list, nested lists included."""
    files = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += listed_sources(line[3:].strip())
        elif line and not line.startswith(("//", "+", "-")):
            files.append(line)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--dat", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--require", help="file list whose every RTL file must have coverage data")
    args = parser.parse_args()

    all_lines = read_lines(args.info)
    all_branches, points = read_points(args.dat)

    def is_rtl(name):
        return name.startswith("rtl/") and not name.startswith("rtl/macros/")

    names = sorted(n for n in set(all_lines) | set(all_branches) if is_rtl(n))
    file_rows, missed = [], []
    units = collections.OrderedDict()
    total = [0, 0, 0, 0]
    for name in names:
        lines = all_lines.get(name, {})
        branches = all_branches.get(name, {})
        counts = [
            sum(1 for c in lines.values() if c),
            len(lines),
            sum(1 for c in branches.values() if c),
            len(branches),
        ]
        unit = units.setdefault(unit_of(name), [0, 0, 0, 0])
        for i, value in enumerate(counts):
            unit[i] += value
            total[i] += value
        file_rows.append([
            name,
            f"{counts[0]}/{counts[1]}",
            f"{percent(counts[0], counts[1]):.1f}",
            f"{counts[2]}/{counts[3]}",
            f"{percent(counts[2], counts[3]):.1f}",
        ])
        for number in sorted(n for n, c in lines.items() if not c):
            missed.append(f"{name}:{number}: line")
        for key in sorted(k for k, c in branches.items() if not c):
            missed.append(f"{name}:{key[0]}: branch {key[2]}")

    def row(label, counts):
        return [
            label,
            f"{counts[0]}/{counts[1]}",
            f"{percent(counts[0], counts[1]):.1f}",
            f"{counts[2]}/{counts[3]}",
            f"{percent(counts[2], counts[3]):.1f}",
        ]

    unit_rows = [row(u, c) for u, c in units.items()] + [row("total", total)]
    header = ["", "lines", "%", "branches", "%"]
    text = ["Per unit", "", table(unit_rows, ["unit"] + header[1:]), "",
            "Per file", "", table(file_rows, ["file"] + header[1:]), ""]

    if points:
        point_rows = [[f"{module}.{name}", count, " ".join(sorted(tests)) or "-"]
                      for (module, name), (count, tests) in sorted(points.items())]
        text += ["Cover points", "", table(point_rows, ["point", "count", "tests"]), ""]
        hit = sum(1 for count, _ in points.values() if count)
        print(f"cover points hit: {hit} of {len(points)}")
    unhit = [f"{module}.{name}" for (module, name), (count, _) in sorted(points.items()) if not count]
    for name in unhit:
        print(f"cover point not reached: {name}")
    report = "\n".join(text)
    pathlib.Path(args.out).write_text(report + "\n")
    pathlib.Path(args.out).with_suffix(".missed").write_text("\n".join(missed) + "\n")
    print(table(unit_rows, ["unit"] + header[1:]))

    # A shipped file that no run built would silently drop out of the figures.
    # Only procedural blocks carry line and branch points, so a package or a
    # module of continuous assignments has no data of its own.
    absent = []
    if args.require:
        absent = [name for name in listed_sources(args.require)
                  if is_rtl(name) and name not in names
                  and re.search(r"\balways", pathlib.Path(name).read_text())]
        for name in absent:
            print(f"no coverage data for {name}")

    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    if min(line_pct, branch_pct) < args.target:
        print(f"coverage below {args.target:.0f}%: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        sys.exit(1)
    if absent or unhit:
        sys.exit(1)


if __name__ == "__main__":
    main()
