#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class CheckError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise CheckError(f"{path} lacks {', '.join(missing)}")
    return data


def read_corners(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 7 and words[3] == "wns" and words[5] == "tns":
            slack[(words[1], words[2])] = (float(words[4]), float(words[6]))
        elif words[0] == "unrouted_nets" and len(words) == 2:
            unrouted = int(words[1])
        else:
            raise CheckError(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"{path} has no {check} slack at corner {corner}")
    if unrouted is None:
        raise CheckError(f"{path} has no count of unrouted nets")
    return slack, unrouted


def read_number(path):
    if not path.is_file():
        raise CheckError(f"missing file {path}")
    return int(path.read_text().split()[0])


def read_commit(path):
    if not path.is_file():
        raise CheckError(f"missing file {path}")
    words = path.read_text().split()
    if len(words) != 1 or len(words[0]) != 40:
        raise CheckError(f"{path} holds no commit")
    return words[0]


def check_unit(unit_dir):
    unit = unit_dir.name
    base = Path("asap7") / unit / "base"
    flow = unit_dir / "flow"
    route = read_json(flow / "logs" / base / "5_2_route.json",
                      ["detailedroute__route__drc_errors"])
    floorplan = read_json(flow / "logs" / base / "2_1_floorplan.json",
                          ["floorplan__design__instance__count__stdcell"])
    final = read_json(flow / "logs" / base / "6_report.json",
                      ["finish__design__instance__count__stdcell",
                       "finish__design__instance__area__stdcell",
                       "finish__design__instance__count__macros"])
    slack, unrouted = read_corners(flow / "reports" / base / "6_corners.rpt")
    equivalence = read_number(unit_dir / "eq" / "eq.rc")
    commit = read_commit(unit_dir / "rtl_commit")
    start = read_number(unit_dir / "start_time")
    layout_end = read_number(unit_dir / "layout_time")
    end = read_number(unit_dir / "end_time")

    figures = {
        "unit": unit,
        "commit": commit[:7],
        "netlist_cells": floorplan["floorplan__design__instance__count__stdcell"],
        "cells": final["finish__design__instance__count__stdcell"],
        "macros": final["finish__design__instance__count__macros"],
        "area": final["finish__design__instance__area__stdcell"],
        "drc": route["detailedroute__route__drc_errors"],
        "unrouted": unrouted,
        "slack": slack,
        "equivalent": equivalence == 0,
        "layout_min": (layout_end - start) / 60.0,
        "total_min": (end - start) / 60.0,
    }
    faults = []
    if figures["drc"] != 0:
        faults.append(f"{figures['drc']} DRC violations")
    if unrouted != 0:
        faults.append(f"{unrouted} unrouted nets")
    for (corner, check), (wns, tns) in sorted(slack.items()):
        if wns < 0 or tns < 0:
            faults.append(f"{check} slack {wns:.1f} ps at {corner}")
    if equivalence != 0:
        faults.append(f"equivalence exit code {equivalence}")
    return figures, faults


def row(figures):
    slack = figures["slack"]
    parts = [figures["unit"], str(figures["netlist_cells"]), str(figures["cells"]),
             str(figures["macros"]),
             f"{figures['area']:.0f}"]
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slack[(corner, check)]
            parts.append(f"{wns:.0f}/{tns:.0f}")
    parts += [str(figures["drc"]), "yes" if figures["equivalent"] else "no",
              f"{figures['total_min']:.0f}", figures["commit"]]
    return "  ".join(parts)


def main():
    parser = argparse.ArgumentParser(
        description="Fail a unit's layout on any unmet sign-off item or missing report.")
    parser.add_argument("unit_dirs", nargs="+", type=Path)
    parser.add_argument("--summary", action="store_true",
                        help="print one row per unit after the checks")
    args = parser.parse_args()

    failed = False
    rows = []
    for unit_dir in args.unit_dirs:
        try:
            figures, faults = check_unit(unit_dir)
        except (CheckError, ValueError) as error:
            print(f"FAIL {unit_dir.name}: {error}")
            failed = True
            continue
        rows.append(row(figures))
        if faults:
            print(f"FAIL {unit_dir.name}: {'; '.join(faults)}")
            failed = True
        else:
            print(f"PASS {unit_dir.name}")
    if args.summary and rows:
        print("unit  netlist_cells  layout_cells  macros  area_um2  WC_setup  WC_hold  BC_setup  BC_hold  drc  equivalent  minutes  rtl")
        print("\n".join(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
