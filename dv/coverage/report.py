"""Summarize merged Verilator coverage over the RTL, per file and per unit."""
import argparse
import collections
import pathlib
import re
import sys

# Branch kinds that are the line itself rather than one arm of a decision
LINE_KINDS = {"block"}


def read_info(path):
    files = collections.OrderedDict()
    name = None
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            name = line[3:]
            files.setdefault(name, {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and name:
            number, count = line[3:].split(",")[:2]
            lines = files[name]["lines"]
            lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif line.startswith("BRDA:") and name:
            number, block, kind, count = line[5:].split(",")
            if kind in LINE_KINDS:
                continue
            key = (int(number), block, kind)
            branches = files[name]["branches"]
            branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    return files


def read_user_points(paths):
    points = collections.Counter()
    for path in paths:
        for line in pathlib.Path(path).read_text(errors="replace").splitlines():
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rsplit("' ", 1)
            fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", body))
            if fields.get("t") != "user" and not fields.get("page", "").startswith("v_user"):
                continue
            where = f"{fields.get('f', '?')}:{fields.get('l', '?')}"
            points[(fields.get("h", "?"), fields.get("o", "?"), where)] += int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table(rows, header):
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)), rule]
    for row in rows:
        out.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)))
    out.append(rule)
    return "\n".join(out)


def unit_of(name):
    parts = pathlib.PurePosixPath(name).parts
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--dat", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    files = {
        name: data
        for name, data in read_info(args.info).items()
        if name.startswith("rtl/") and not name.startswith("rtl/macros/")
    }
    file_rows, missed = [], []
    units = collections.OrderedDict()
    total = [0, 0, 0, 0]
    for name in sorted(files):
        lines = files[name]["lines"]
        branches = files[name]["branches"]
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

    points = read_user_points(args.dat)
    if points:
        point_rows = [[h, o or "-", w, c] for (h, o, w), c in sorted(points.items())]
        text += ["Cover points", "", table(point_rows, ["instance", "point", "where", "count"]), ""]
    report = "\n".join(text)
    pathlib.Path(args.out).write_text(report + "\n")
    pathlib.Path(args.out).with_suffix(".missed").write_text("\n".join(missed) + "\n")
    print(table(unit_rows, ["unit"] + header[1:]))

    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    if min(line_pct, branch_pct) < args.target:
        print(f"coverage below {args.target:.0f}%: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        sys.exit(1)


if __name__ == "__main__":
    main()
