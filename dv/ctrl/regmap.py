#!/usr/bin/env python3
"""Register table of the control-plane testbench, read from the register map of the interface specification and the C register header."""
import argparse
import fnmatch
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
MACRO = re.compile(r"^#define\s+CUP_\w+\(\s*\w+(?:\s*,\s*\w+)*\s*\)\s+(.*)$")
MODE_CODES = re.compile(r"MODE uses the receiver-mode codes:\s+((?:\d+ [A-Z]+,?\s*(?:and\s+)?)+)")
NAME = re.compile(r"^[A-Z][A-Z0-9_]+$")
HEADING = re.compile(r"^(-{3,}|~{3,})$")
WINDOW_ROW = re.compile(r"^(\S.*?)\s{2,}(both|chain|common)\s{2,}(\S.*)$")
STRIDE = re.compile(r"window at byte offset\s+``c \* (0x[0-9A-Fa-f]+)``")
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
    windows = []
    text = open(path).read()
    lines = text.splitlines()
    inside = False
    table = None  # "reg", "bits:<group>", "event", "window" or "other"
    border_count = 0
    section = ""
    for number, raw in enumerate(lines, 1):
        line = raw.rstrip()
        if number < len(lines) and HEADING.match(lines[number]) and len(lines[number]) == len(line):
            section = line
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
            elif heading[:3] == ["section", "block", "registers"]:
                kind = "window"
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
                registers.append([int(offset, 16), name, access, int(reset, 16), implemented == "yes", fields,
                                  section])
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
        elif table == "window":
            found = WINDOW_ROW.match(line)
            if found:
                windows.append([found.group(1), found.group(2), found.group(3), number])
            elif re.match(r"^\s{20,}\S", line) and windows:
                windows[-1][2] += " " + line.strip()
            else:
                problems.add(f"{path}:{number}: register window row not understood: {line.strip()}")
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
    stride = STRIDE.search(" ".join(text.split()))
    if not stride:
        problems.add(f"{path}: the stride of the register windows is not stated")
    return registers, bit_tables, events, modes, windows, int(stride.group(1), 16) if stride else 0


def window_blocks(path, registers, windows, problems):
    """Block of every register, "chain" or "common", from the table of register windows.

    A row lists patterns with fnmatch wildcards, a range "``A`` to ``B``" in offset order, a pattern
    followed by its own block, or "the others" of the row's section. A register takes the row of its
    own section first (a section heading that starts with the row's name), and any row otherwise."""
    items = []
    for section, block, text, number in windows:
        for part in (piece.strip() for piece in text.split(",")):
            span = re.match(r"^``([A-Z0-9_*]+)``\s+to\s+``([A-Z0-9_*]+)``$", part)
            single = re.match(r"^``([A-Z0-9_*]+)``(?:\s+(chain|common))?$", part)
            others = re.match(r"^the others\s+(chain|common)$", part)
            if span:
                matching = [row for row in registers if fnmatch.fnmatchcase(row[1], span.group(1))]
                ending = [row for row in registers if fnmatch.fnmatchcase(row[1], span.group(2))]
                if not matching or not ending:
                    problems.add(f"{path}:{number}: range {part} matches no register")
                    continue
                low, high = min(row[0] for row in matching), max(row[0] for row in ending)
                items.append((section, block, lambda row, low=low, high=high: low <= row[0] <= high, part))
            elif single:
                pattern = single.group(1)
                own = single.group(2) or block
                if own not in ("chain", "common"):
                    problems.add(f"{path}:{number}: {part} has no block")
                    continue
                items.append((section, own, lambda row, pattern=pattern: fnmatch.fnmatchcase(row[1], pattern), part))
            elif others:
                items.append((section, others.group(1), None, part))
            else:
                problems.add(f"{path}:{number}: register window entry not understood: {part}")
    blocks = {}
    notes = []
    for row in registers:
        name, heading = row[1], row[6]
        own = [item for item in items if heading.startswith(item[0])]
        found = [item for item in own if item[2] is not None and item[2](row)]
        if not found:
            found = [item for item in items if item[2] is not None and item[2](row)]
        if not found:
            found = [item for item in own if item[2] is None]
        if not found:
            problems.add(f"register {name} ({heading}) is in no register window")
            continue
        kinds = {item[1] for item in found}
        if len(kinds) > 1:
            problems.add(f"register {name} is both chain and common ({', '.join(item[3] for item in found)})")
            continue
        elsewhere = [item for item in items if item[2] is not None and item[2](row) and item[1] not in kinds]
        if elsewhere:
            notes.append(f"{name}: {found[0][3]} of section {found[0][0]} ({found[0][1]}) taken over "
                         f"{elsewhere[0][3]} of section {elsewhere[0][0]} ({elsewhere[0][1]})")
        blocks[name] = kinds.pop()
    return blocks, notes


def read_header(path, problems):
    values = {}
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line.startswith("#define"):
            continue
        found = DEFINE.match(line)
        macro = MACRO.match(line)
        if found:
            values[found.group(1)] = int(found.group(2), 0)
        elif macro and not re.search(r"\b\d", macro.group(1)):
            # a function-like macro of names only adds no number
            continue
        elif line != "#define CUP_RX_REGS_H":
            problems.add(f"{path}:{number}: define not understood: {line}")
    return values


def cross_check(registers, bit_tables, events, modes, stride, header, problems):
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
    for offset, name, access, reset, implemented, text, _ in registers:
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
        repeated = {field for _, field in spec if field is not None and [f for _, f in spec].count(field) > 1}
        for mask, field in spec:
            if field in repeated:
                if mask not in owned.values():
                    problems.add(f"{name}: specified field {field} 0x{mask:08X} has no header field")
            elif field is not None:
                if owned.get(field) != mask:
                    problems.add(f"{name} field {field}: header mask "
                                 f"{'missing' if field not in owned else f'0x{owned[field]:08X}'}, specified 0x{mask:08X}")
            elif owned and mask not in owned.values():
                problems.add(f"{name}: specified field 0x{mask:08X} has no header field")
        spec_masks = {mask for mask, _ in spec}
        for field, mask in owned.items():
            if mask not in spec_masks and field not in repeated:
                problems.add(f"{name}: header field {field} (0x{mask:08X}) is not in the specification")

    want("RX_CHAIN_STRIDE", stride, "stride of the register windows")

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
    rows, bit_tables, events, modes, windows, stride = read_spec(args.spec, problems)
    blocks, notes = window_blocks(args.spec, rows, windows, problems)
    if len(rows) < 100:
        problems.add(f"{args.spec}: only {len(rows)} registers in the register map")
    if len({row[0] for row in rows}) != len(rows):
        problems.add(f"{args.spec}: two registers share an offset")
    header = read_header(args.header, problems) if args.header else {}
    header_fields = {}
    if args.header:
        header_fields = cross_check(rows, bit_tables, events, modes, stride, header, problems)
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
        for offset, name, access, reset, implemented, fields, _ in rows:
            out.write(f"  add_register('h{offset:03X}, \"{name}\", {KINDS[access]}, 32'h{reset:08X}, "
                      f"32'h{masks[name]:08X}, {int(implemented)}, {int(blocks.get(name) == 'chain')});\n")
        out.write("endfunction\n\n")
        out.write(f"function automatic int unsigned window_stride();\n  return 'h{stride:X};\nendfunction\n\n")

        # Header values and fields, read back through the bus by the header case
        out.write("function automatic void load_header_table();\n")
        if args.header:
            for offset, name, access, reset, implemented, fields, _ in rows:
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
    for note in notes:
        print(f"window table: {note}")
    print(f"{len(rows)} registers ({sum(block == 'chain' for block in blocks.values())} per chain), "
          f"window stride 0x{stride:X}, {len(header)} header values")


if __name__ == "__main__":
    main()
