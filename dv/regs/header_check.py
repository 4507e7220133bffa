#!/usr/bin/env python3
"""Turn every #define of the C register header into a check against the register package."""
import argparse
import os
import re
import subprocess
import sys
import tempfile

DEFINE = re.compile(r"^#define\s+(CUP_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$")
PKG_NAME = re.compile(r"localparam\s+[^=]*?\b(\w+)\s*=")
P = "cup_reg_pkg::"


def expression(name, pkg):
    """SystemVerilog expression of the package value that a header name stands for."""
    body = name[4:]
    for suffix, prefix in (("_OFFSET", "ADDR_"), ("_RESET", "RST_")):
        if body.endswith(suffix) and prefix + body[: -len(suffix)] in pkg:
            return f"64'({P}{prefix}{body[:-len(suffix)]})", prefix + body[: -len(suffix)]
    # A register without a reset constant resets to zero, which the register-map tests read back
    if body.endswith("_RESET") and "ADDR_" + body[:-6] in pkg and "RST_" + body[:-6] not in pkg:
        return "64'(0)", "ADDR_" + body[:-6]
    if body.endswith("_SHIFT") or body.endswith("_MASK"):
        base = body.rsplit("_", 1)[0]
        shift = body.endswith("_SHIFT")
        if base + "_LSB" in pkg:
            if shift:
                return f"64'({P}{base}_LSB)", base + "_LSB"
            return f"64'({P}field_mask({P}{base}_LSB, {P}{base}_W))", base + "_W"
        if base + "_BIT" in pkg:
            if shift:
                return f"64'({P}{base}_BIT)", base + "_BIT"
            return f"64'(1) << {P}{base}_BIT", base + "_BIT"
    if body.startswith("EVCODE_") and body in pkg:
        return f"64'({P}{body})", body
    if body.startswith("MODE_") and "MODECODE_" + body[5:] in pkg:
        return f"64'({P}MODECODE_{body[5:]})", "MODECODE_" + body[5:]
    if body == "RX_CHAIN_STRIDE" and "CHAIN_STRIDE" in pkg:
        return f"64'({P}CHAIN_STRIDE)", "CHAIN_STRIDE"
    return None, None


# Chain windows and registers whose address the header's chain macro must give
CHAIN_PROBES = [(0, "CTRL"), (1, "CTRL"), (1, "MET_PROFILE"), (1, "SEL_CUT_COUNT"), (0, "EVQ_CODE")]


def chain_addresses(header, folder):
    """CUP_RX_CHAIN_ADDR of each probe, computed by a C program built with the header."""
    source = os.path.join(folder, "chain.c")
    binary = os.path.join(folder, "chain")
    with open(source, "w") as handle:
        handle.write(f'#include <stdio.h>\n#include "{os.path.abspath(header)}"\nint main(void) {{\n')
        for chain, name in CHAIN_PROBES:
            handle.write(f'  printf("%u\\n", (unsigned)CUP_RX_CHAIN_ADDR({chain}u, CUP_{name}_OFFSET));\n')
        handle.write("  return 0;\n}\n")
    built = subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-o", binary, source],
                           capture_output=True, text=True)
    if built.returncode != 0:
        print(built.stderr)
        return None
    ran = subprocess.run([binary], capture_output=True, text=True)
    return [int(word) for word in ran.stdout.split()] if ran.returncode == 0 else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("header")
    parser.add_argument("package")
    parser.add_argument("out")
    args = parser.parse_args()

    with open(args.package) as handle:
        pkg = set(PKG_NAME.findall(handle.read()))
    defines = []
    with open(args.header) as handle:
        for line in handle:
            match = DEFINE.match(line.strip())
            if match:
                defines.append((match.group(1), int(match.group(2), 0)))
    if len(defines) < 300:
        sys.exit(f"only {len(defines)} defines in {args.header}")

    failures = 0
    covered = set()
    lines = []
    for name, value in defines:
        expr, source = expression(name, pkg)
        if expr is None:
            print(f"{name} has no counterpart in the register package")
            failures += 1
            continue
        covered.add(source)
        lines.append(f'check_value("{name}", 64\'h{value:X}, {expr});\n')

    # Every offset, reset value, field and code of the package must be in the header
    wanted = {n for n in pkg if (n.startswith(("ADDR_", "RST_", "EVCODE_", "MODECODE_"))
                                 or n.endswith(("_LSB", "_BIT")) or n == "CHAIN_STRIDE") and n != "ADDR_W"}
    missing = [n for n in sorted(wanted) if n not in covered]
    for name in missing:
        print(f"{name} of the register package is missing from the header")
    failures += len(missing)

    # The header must compile as C
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "use.c")
        with open(source, "w") as handle:
            handle.write(f'#include "{os.path.abspath(args.header)}"\n'
                         "unsigned offset_of_ctrl(void) { return CUP_CTRL_OFFSET; }\n")
        result = subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-fsyntax-only", source],
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stderr)
            failures += 1

        # The chain macro against the window stride and offsets of the package
        addresses = chain_addresses(args.header, folder)
        if addresses is None or len(addresses) != len(CHAIN_PROBES):
            print("CUP_RX_CHAIN_ADDR did not build or run")
            failures += 1
        else:
            for (chain, name), address in zip(CHAIN_PROBES, addresses):
                lines.append(f'check_value("CUP_RX_CHAIN_ADDR({chain}, CUP_{name}_OFFSET)", '
                             f"64'd{address}, 64'({chain}) * {P}CHAIN_STRIDE + {P}ADDR_{name});\n")

    with open(args.out, "w") as out:
        out.writelines(lines)
    print(f"{len(lines)} header values to check")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
