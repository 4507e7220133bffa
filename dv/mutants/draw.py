"""Draw mutant lines with shuf and append their rows to the mutant table."""
import argparse
import csv
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(
    r"valid|state|mode|first|last|count|ptr|enable|armed|commit|ready|drop|"
    r"flag|busy|load|anchor|sel|start|done|ovf|full|empty|bank|gen|idx|addr|"
    r"if \(|rst|gear|held|req|_en\b|<= 1'b[01];")
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|a_\w+\s*:|\$|import|module|"
                  r"input|output|parameter|localparam|typedef|logic|wire|"
                  r"genvar|end|begin|else\s*$|case|default)")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]


def candidates(files):
    rows = []
    for path in files:
        lines = pathlib.Path(path).read_text().splitlines()
        in_assert = False
        for number, text in enumerate(lines, 1):
            # Assertions sit at the end of a module, under a label or only in the guard
            if "ASSERTIONS" in text or text.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert or SKIP.match(text) or not text.strip():
                continue
            if any(re.search(op, text) for op, _ in OPERATORS):
                rows.append(f"{path}:{number}")
    return rows


def mutate(text):
    for op, new in OPERATORS:
        match = re.search(op, text)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", default="cupola")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = list(csv.DictReader(table.open())) if table.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}
    # Ids of rows that left the table are never given again
    removed = pathlib.Path(args.table).with_name("removed.txt")
    gone = [line.split()[0] for line in removed.read_text().splitlines()
            if line.strip()] if removed.exists() else []
    next_id = 1 + max([int(r["id"][1:]) for r in rows] + [int(g[1:]) for g in gone] or [0])

    pool = candidates(args.files)
    seed_file = pathlib.Path("build/mutants/seed")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((args.seed + args.unit).encode() * 4096)
    drawn = subprocess.run(["shuf", f"--random-source={seed_file}"],
                           input="\n".join(pool), capture_output=True,
                           text=True, check=True).stdout.split()

    want = {"control": args.control, "datapath": args.count - args.control}
    for item in drawn:
        path, number = item.rsplit(":", 1)
        if (path, number) in taken:
            continue
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL.search(text) else "datapath"
        if want[kind] == 0:
            continue
        new = mutate(text)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind,
                     "file": path, "line": number, "old": text.strip(),
                     "new": new.strip(), "test": args.test})
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
