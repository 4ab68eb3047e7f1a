#!/usr/bin/env python3
"""Rank the units of the mapped netlist by cells and list the largest flip-flop registers."""
import collections
import re
import sys

REGISTER_MIN = 256
FLOP = re.compile(r"^sg13g2_(s?df|dl[hl])")
INSTANCE = re.compile(r"^  (\S+) (\\\S+|\S+)\s+\($")


def unit(path):
    # Merge the ports, and split a port into its RX, TSU, TX and editor
    parts = re.sub(r"\[\d+\]", "[*]", path).split(".")[1:]
    if not parts:
        return "top"
    if parts[0] == "g_port[*]" and len(parts) > 2:
        return ".".join(parts[:3])
    return parts[0]


def main(netlist):
    units = collections.defaultdict(lambda: {"cells": 0, "flops": 0, "macros": 0})
    registers = collections.Counter()
    module = None

    # Count the cells of every kept module, named by its instance path
    print(f"units: reading {netlist}", file=sys.stderr)
    for line in open(netlist):
        if line.startswith("module "):
            name = line.split()[1].split("(")[0].lstrip("\\")
            module = name.split("$", 1)[1] if "$" in name else name
            continue
        match = INSTANCE.match(line)
        if not match or module is None:
            continue
        cell, name = match.group(1), match.group(2).lstrip("\\")
        row = units[unit(module)]
        if cell.startswith("RM_IHPSG13_"):
            row["macros"] += 1
        elif cell.startswith("sg13g2_"):
            row["cells"] += 1
            if FLOP.match(cell):
                row["flops"] += 1
                register = re.sub(r"\$_.*$", "", name)
                register = re.sub(r"\[\d+\]", "[]", register)
                path = re.sub(r"\[\d+\]", "[*]", module)
                registers[(path, register)] += 1

    # Print the units
    cells = sum(row["cells"] for row in units.values())
    flops = sum(row["flops"] for row in units.values())
    print(f"units: {cells} standard cells, {flops} flip-flops in the mapped netlist (ports summed)")
    print(f"{'cells':>9} {'flops':>7} {'macros':>6}  unit")
    for name, row in sorted(units.items(), key=lambda item: item[1]["cells"], reverse=True):
        print(f"{row['cells']:>9} {row['flops']:>7} {row['macros']:>6}  {name}")

    # Print the largest registers, summed over the ports and domains
    print(f"units: flip-flop registers of {REGISTER_MIN} bits or more (ports and generate indices summed)")
    for (path, register), count in registers.most_common():
        if count < REGISTER_MIN:
            break
        print(f"{count:>9}  {path}: {register}")


if __name__ == "__main__":
    main(sys.argv[1])
