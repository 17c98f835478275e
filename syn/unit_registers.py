#!/usr/bin/env python3
"""Registers of a flat netlist per top-level instance."""

import argparse
import gzip
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{")
STORAGE = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\w+)")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")
TOP_LEVEL_NAME = re.compile(r"^\\?((?:g_\w+\[\d+\]\.)?u_\w+?)[./]")
SYNTH_REGISTERS = re.compile(r"^\s+registers\s+(\d+)$")


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def storage_cells(paths):
    """Names of the library cells that hold state: those with an ff or latch group."""
    cells = set()
    for path in paths:
        cell = None
        with open_text(path) as handle:
            for line in handle:
                match = CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                if cell is not None and STORAGE.match(line):
                    cells.add(cell)
    return cells


def count_registers(netlist, top, registers):
    counts = {}
    modules = []
    in_top = False
    with open(netlist) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                modules.append(match.group(1))
                in_top = match.group(1) == top
                continue
            if line.startswith("endmodule"):
                in_top = False
                continue
            if not in_top:
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) not in registers:
                continue
            name = TOP_LEVEL_NAME.match(match.group(2))
            unit = name.group(1) if name else "(top level)"
            counts[unit] = counts.get(unit, 0) + 1
    return counts, modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files of the netlist")
    parser.add_argument("--synth-summary", help="synthesis summary whose register count must match")
    args = parser.parse_args()

    registers = storage_cells(args.lib)
    if not registers:
        sys.exit("unit registers: no flip-flop or latch cell in the libraries")
    counts, modules = count_registers(args.netlist, args.top, registers)

    # Refuse a netlist that cannot be counted
    if args.top not in modules:
        sys.exit(f"unit registers: no module {args.top} in {args.netlist}")
    if len(modules) > 1:
        sys.exit(f"unit registers: {args.netlist} is not flat ({len(modules)} modules)")
    if not counts:
        sys.exit(f"unit registers: no register in {args.netlist}")

    total = sum(counts.values())
    print(f"unit registers: {args.netlist}")
    for unit, count in sorted(counts.items(), key=lambda item: (-item[1], item[0])):
        print(f"  {unit:20} {count:>9,}")
    print(f"  {'total':20} {total:>9,}")

    # Compare with the count of synthesis
    if args.synth_summary:
        with open(args.synth_summary) as handle:
            found = [SYNTH_REGISTERS.match(line) for line in handle]
        found = [match.group(1) for match in found if match]
        if not found:
            sys.exit(f"unit registers: no register count in {args.synth_summary}")
        if int(found[0]) != total:
            sys.exit(f"unit registers: FAIL, {total} counted but synthesis reports {found[0]}")
        print("unit registers: total matches synthesis")
    return 0


if __name__ == "__main__":
    sys.exit(main())
