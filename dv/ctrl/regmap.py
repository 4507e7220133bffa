#!/usr/bin/env python3
"""Register table of the control-plane testbench, read from the register map of the interface specification."""
import argparse
import os
import re
import sys

ROW = re.compile(r"^0x([0-9A-F]{3})\s+([A-Z0-9_]+)\s+(RW|RO|WO|W1C)\s+0x([0-9A-F]{8})\s+(yes|no)\s+(.*)$")
MORE = re.compile(r"^\s+(\S.*)$")
BITS = re.compile(r"\[(\d+)(?::(\d+))?\]")
EVENT = re.compile(r"^0x([0-9A-F]{2})\s+([A-Z_]+)\s+(\S.*)$")
KINDS = {"RW": "ACCESS_RW", "RO": "ACCESS_RO", "WO": "ACCESS_WO", "W1C": "ACCESS_W1C"}


def read_map(path):
    rows = []
    inside = False
    with open(path) as spec:
        for line in spec:
            line = line.rstrip()
            if line.startswith("Register map"):
                inside = True
            elif line.startswith("Resets"):
                inside = False
            if not inside:
                continue
            found = ROW.match(line)
            if found:
                rows.append(list(found.groups()))
            elif rows and MORE.match(line) and not line.strip().startswith("="):
                rows[-1][5] += " " + line.strip()
    return rows


def read_events(path):
    events = []
    with open(path) as spec:
        for line in spec:
            found = EVENT.match(line.rstrip())
            if found:
                events.append((int(found.group(1), 16), found.group(2), found.group(3)))
    return events


def mask_of(fields):
    spans = BITS.findall(fields)
    if not spans:
        return 0xFFFFFFFF
    mask = 0
    for high, low in spans:
        low = low or high
        mask |= ((1 << (int(high) - int(low) + 1)) - 1) << int(low)
    return mask


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("spec")
    parser.add_argument("out")
    args = parser.parse_args()

    rows = read_map(args.spec)
    if len(rows) < 100:
        sys.exit(f"{args.spec}: only {len(rows)} registers in the register map")
    if len({row[0] for row in rows}) != len(rows):
        sys.exit(f"{args.spec}: two registers share an offset")

    # A register described "as NAME" has the fields of NAME
    fields_of = {row[1]: row[5] for row in rows}
    for row in rows:
        alias = re.match(r"as (\w+)", row[5])
        if alias and alias.group(1) in fields_of:
            row[5] = fields_of[alias.group(1)]

    partial = f"{args.out}.{os.getpid()}"
    with open(partial, "w") as out:
        out.write("function automatic void load_register_table();\n")
        for offset, name, access, reset, implemented, fields in rows:
            out.write(f"  add_register('h{offset}, \"{name}\", {KINDS[access]}, 32'h{reset}, "
                      f"32'h{mask_of(fields):08X}, {int(implemented == 'yes')});\n")
        out.write("endfunction\n\n")

        # Switch events carry an entry index or a mask of entries
        out.write("function automatic bit event_data_is_mask(int code);\n")
        out.write("  case (code)\n")
        for code, name, data in read_events(args.spec):
            if "mask" in data:
                out.write(f"    'h{code:02X}: return 1;  // {name}\n")
        out.write("    default: return 0;\n  endcase\nendfunction\n")
    os.replace(partial, args.out)


if __name__ == "__main__":
    main()
