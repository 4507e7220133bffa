#!/usr/bin/env python3
"""Register table of the control-plane testbench, read from the register map of the interface specification and the C register header."""
import argparse
import functools
import operator
import os
import re
import sys

ROW = re.compile(r"^0x([0-9A-F]{3})\s+([A-Z0-9_]+)\s+(RW|RO|WO|W1C)\s+0x([0-9A-F]{8})\s+(yes|no)\s+(.*)$")
MORE = re.compile(r"^\s{40,}(\S.*)$")
BORDER = re.compile(r"^=+(\s+=+)+\s*$")
BITS = re.compile(r"\[(\d+)(?::(\d+))?\]")
BIT_ROW = re.compile(r"^(\d+)\s+([A-Z][A-Z0-9_]+)\s+(yes|no)\s+(\S.*)$")
EVENT = re.compile(r"^0x([0-9A-F]{2})\s+([A-Z_]+)\s+(\S.*)$")
DEFINE = re.compile(r"^#define\s+CUP_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u$")
MODE_CODES = re.compile(r"MODE uses the receiver-mode codes:\s+((?:\d+ [A-Z]+,?\s*(?:and\s+)?)+)")
NAME = re.compile(r"^[A-Z][A-Z0-9_]+$")
KINDS = {"RW": "ACCESS_RW", "RO": "ACCESS_RO", "WO": "ACCESS_WO", "W1C": "ACCESS_W1C"}


class Problems:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)


def span(high, low):
    low = high if low is None else low
    return ((1 << (high - low + 1)) - 1) << low


def fields_of(text):
    """(mask, name or None) of every bracketed field of a register description."""
    found = []
    parts = re.split(r"(?=\[\d+(?::\d+)?\])", text)
    for part in parts:
        bits = re.match(r"\[(\d+)(?::(\d+))?\]\s*(.*)$", part.strip(), re.S)
        if not bits:
            continue
        high, low = int(bits.group(1)), bits.group(2)
        word = re.split(r"[\s,]", bits.group(3).strip(), maxsplit=1)[0] if bits.group(3).strip() else ""
        found.append((span(high, int(low) if low else None), word if NAME.match(word) else None))
    return found


def read_spec(path, problems):
    """Register rows, ERR and EVT bit rows, event codes and mode codes of the specification."""
    registers = []
    bit_tables = {}
    events = {}
    modes = {}
    text = open(path).read()
    lines = text.splitlines()
    inside = False
    table = None  # "reg", "bits:<group>", "event" or "other"
    border_count = 0
    for number, raw in enumerate(lines, 1):
        line = raw.rstrip()
        if line.startswith("Register map") or line.startswith("Times and formats"):
            inside = True
        elif line.startswith("Resets") and inside and lines[number].startswith("---"):
            inside = False
        if not inside:
            continue
        if BORDER.match(line):
            if table is None:
                table, border_count = "header", 1
            else:
                border_count += 1
                if border_count == 3:
                    table = None
            continue
        if table == "header":
            heading = line.split()
            if heading[:2] == ["offset", "name"]:
                kind = "reg"
            elif heading[:1] == ["bit"] and len(heading) > 1 and heading[1] in ("ERR_STATUS", "EVT_STATUS"):
                kind = "bits:" + heading[1][:3]
            elif heading[:2] == ["code", "event"]:
                kind = "event"
            else:
                kind = "other"
            table = kind
            continue
        if table is None or table == "other" or not line.strip():
            continue
        if table == "reg":
            found = ROW.match(line)
            if found:
                offset, name, access, reset, implemented, fields = found.groups()
                registers.append([int(offset, 16), name, access, int(reset, 16), implemented == "yes", fields])
            elif MORE.match(line) and registers:
                registers[-1][5] += " " + line.strip()
            else:
                problems.add(f"{path}:{number}: register row not understood: {line.strip()}")
        elif table.startswith("bits:"):
            found = BIT_ROW.match(line)
            if found:
                bit_tables.setdefault(table[5:], []).append((int(found.group(1)), found.group(2)))
            elif not re.match(r"^\s{20,}\S", line):
                problems.add(f"{path}:{number}: status bit row not understood: {line.strip()}")
        elif table == "event":
            found = EVENT.match(line)
            if found:
                events[found.group(2)] = [int(found.group(1), 16), found.group(3)]
            elif re.match(r"^\s{20,}\S", line) and events:
                last = list(events)[-1]
                events[last][1] += " " + line.strip()
            else:
                problems.add(f"{path}:{number}: event row not understood: {line.strip()}")
    codes = MODE_CODES.search(" ".join(text.split()))
    if not codes:
        problems.add(f"{path}: the receiver-mode codes are not stated")
    else:
        for value, name in re.findall(r"(\d+) ([A-Z]+)", codes.group(1)):
            modes[name] = int(value)
    return registers, bit_tables, events, modes


def read_header(path, problems):
    values = {}
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line.startswith("#define"):
            continue
        found = DEFINE.match(line)
        if found:
            values[found.group(1)] = int(found.group(2), 0)
        elif line != "#define CUP_RX_REGS_H":
            problems.add(f"{path}:{number}: define not understood: {line}")
    return values


def cross_check(registers, bit_tables, events, modes, header, problems):
    """Compare offsets, resets and fields of the specification with the header.

    Returns the header's field masks of every register."""
    by_name = {row[1]: row for row in registers}
    used = set()
    register_fields = {}

    def want(key, value, what):
        if key not in header:
            problems.add(f"header lacks CUP_{key} ({what}, specified 0x{value:X})")
        elif header[key] != value:
            problems.add(f"CUP_{key} is 0x{header[key]:X}, specified 0x{value:X} ({what})")
        used.add(key)

    # Header fields by group: <GROUP>_<FIELD>_SHIFT and _MASK
    groups = {}
    for key, value in header.items():
        if key.endswith("_SHIFT") and key[:-6] + "_MASK" in header:
            base = key[:-6]
            mask = header[base + "_MASK"]
            if mask == 0 or mask >> value << value != mask or ((mask >> value) + 1) & (mask >> value):
                problems.add(f"CUP_{base}: mask 0x{mask:08X} does not start at shift {value}")
            groups[base] = (value, mask)
            used.update((key, base + "_MASK"))

    def header_fields(register):
        """Fields of the header that belong to a register: its own, or its family's."""
        prefixes = [register, re.sub(r"\d+$", "", register)]
        owned = {}
        for base, (shift, mask) in groups.items():
            for prefix in prefixes:
                if base.startswith(prefix + "_"):
                    rest = base[len(prefix) + 1:]
                    longer = [r for r in by_name if r != register and base.startswith(r + "_") and len(r) > len(prefix)]
                    if not longer:
                        owned[rest] = mask
        return owned

    # Registers: offset, reset and fields
    for offset, name, access, reset, implemented, text in registers:
        want(name + "_OFFSET", offset, "offset")
        want(name + "_RESET", reset, "reset value")
        alias = re.match(r"(?:as|.*layout of) (\w+)", text)
        source = alias.group(1) if alias and alias.group(1) in by_name else name
        spec = fields_of(by_name[source][5])
        if name in ("ERR_STATUS", "ERR_ENABLE", "EVT_STATUS", "EVT_ENABLE"):
            group = name[:3]
            owned = {field: groups.get(f"{group}_{field}", (None, None))[1] for _, field in bit_tables.get(group, [])}
            for bit, field in bit_tables.get(group, []):
                if owned[field] != 1 << bit:
                    problems.add(f"{name} bit {bit} {field}: header mask {owned[field]}")
            union = 0
            for mask in owned.values():
                union |= mask or 0
            if spec and union != spec[0][0]:
                problems.add(f"{name}: header bits 0x{union:08X}, specified field 0x{spec[0][0]:08X}")
            register_fields[name] = sorted(mask for mask in owned.values() if mask)
            continue
        owned = header_fields(source)
        register_fields[name] = sorted(owned.values())
        for mask, field in spec:
            if field is not None:
                if owned.get(field) != mask:
                    problems.add(f"{name} field {field}: header mask "
                                 f"{'missing' if field not in owned else f'0x{owned[field]:08X}'}, specified 0x{mask:08X}")
            elif owned and mask not in owned.values():
                problems.add(f"{name}: specified field 0x{mask:08X} has no header field")
        spec_masks = {mask for mask, _ in spec}
        for field, mask in owned.items():
            if mask not in spec_masks:
                problems.add(f"{name}: header field {field} (0x{mask:08X}) is not in the specification")

    # Status bits, receiver modes and event codes
    for group, rows in bit_tables.items():
        for bit, field in rows:
            used.update((f"{group}_{field}_SHIFT", f"{group}_{field}_MASK"))
    for name, value in modes.items():
        want("MODE_" + name, value, "receiver-mode code")
    for name, (code, data) in events.items():
        want("EVCODE_" + name, code, "event code")
        for mask, _ in fields_of(data):
            for base, (shift, field_mask) in groups.items():
                if base.startswith(name + "_") and field_mask == mask:
                    used.update((base + "_SHIFT", base + "_MASK"))

    # Header entries that no table accounts for
    for key in sorted(set(header) - used):
        problems.add(f"CUP_{key} of the header matches nothing in the specification")
    return register_fields


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("spec")
    parser.add_argument("out")
    parser.add_argument("--header", help="C register header to check against the specification")
    args = parser.parse_args()

    problems = Problems()
    rows, bit_tables, events, modes = read_spec(args.spec, problems)
    if len(rows) < 100:
        problems.add(f"{args.spec}: only {len(rows)} registers in the register map")
    if len({row[0] for row in rows}) != len(rows):
        problems.add(f"{args.spec}: two registers share an offset")
    header = read_header(args.header, problems) if args.header else {}
    header_fields = {}
    if args.header:
        header_fields = cross_check(rows, bit_tables, events, modes, header, problems)
    if problems.lines:
        for line in problems.lines:
            print(line)
        sys.exit(f"{len(problems.lines)} differences or unreadable rows")

    # A register described "as NAME" or "layout of NAME" has the fields of NAME
    masks = {}
    for row in rows:
        alias = re.match(r"(?:as|.*layout of) (\w+)", row[5])
        source = next((r for r in rows if alias and r[1] == alias.group(1)), row)
        spans = fields_of(source[5])
        masks[row[1]] = 0xFFFFFFFF if not spans else functools.reduce(operator.or_, (mask for mask, _ in spans))

    partial = f"{args.out}.{os.getpid()}"
    with open(partial, "w") as out:
        out.write("function automatic void load_register_table();\n")
        for offset, name, access, reset, implemented, fields in rows:
            out.write(f"  add_register('h{offset:03X}, \"{name}\", {KINDS[access]}, 32'h{reset:08X}, "
                      f"32'h{masks[name]:08X}, {int(implemented)});\n")
        out.write("endfunction\n\n")

        # Header values and fields, read back through the bus by the header case
        out.write("function automatic void load_header_table();\n")
        if args.header:
            for offset, name, access, reset, implemented, fields in rows:
                out.write(f"  add_header(\"{name}\", 'h{header[name + '_OFFSET']:03X}, "
                          f"32'h{header[name + '_RESET']:08X});\n")
            for name, masks in header_fields.items():
                for mask in masks:
                    out.write(f"  add_header_field(\"{name}\", 32'h{mask:08X});\n")
        out.write("endfunction\n\n")

        # Switch events carry an entry index or a mask of entries
        out.write("function automatic bit event_data_is_mask(int code);\n")
        out.write("  case (code)\n")
        for name, (code, data) in sorted(events.items(), key=lambda item: item[1][0]):
            if "mask" in data:
                out.write(f"    'h{code:02X}: return 1;  // {name}\n")
        out.write("    default: return 0;\n  endcase\nendfunction\n")
    os.replace(partial, args.out)
    print(f"{len(rows)} registers, {len(header)} header values")


if __name__ == "__main__":
    main()
