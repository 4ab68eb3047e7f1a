#!/usr/bin/env python3
"""Rank the units of the design by generic-gate count before ABC."""
import json
import sys

WIDE_MIN = 16
MEMORY_MIN_BITS = 1024


def load(path):
    text = open(path).read()
    return json.loads(text[text.index("{"):])["modules"]


def unit(name):
    # Strip the instance suffix that the slang front end adds to every module
    return name.lstrip("\\").split("$")[0]


def main(reports, limit):
    gates = load(f"{reports}/size_gates.json")

    # Add up each unit over its instances
    units = {}
    for name, stat in gates.items():
        by_type = stat.get("num_cells_by_type", {})
        row = units.setdefault(unit(name), {"cells": 0, "flops": 0, "inst": 0})
        row["inst"] += 1
        row["cells"] += sum(n for cell, n in by_type.items() if cell not in gates)
        row["flops"] += sum(n for cell, n in by_type.items() if cell.startswith("$_") and "DFF" in cell)
    ranked = sorted(units.items(), key=lambda item: item[1]["cells"], reverse=True)

    # Print the largest units
    total = sum(row["cells"] for row in units.values())
    flops = sum(row["flops"] for row in units.values())
    print(f"size: {total} generic cells, {flops} flip-flops, {len(gates)} module instances")
    print(f"size: largest {limit} units by generic cells (cells exclude submodules)")
    print(f"{'cells':>9} {'flops':>7} {'inst':>4}  unit")
    for name, row in ranked[:limit]:
        print(f"{row['cells']:>9} {row['flops']:>7} {row['inst']:>4}  {name}")

    # Print the wide multipliers and dividers and the memories built of flip-flops
    print(f"size: multipliers and dividers of {WIDE_MIN} bits or more, flip-flop memories of {MEMORY_MIN_BITS} bits or more")
    seen = {}
    for line in open(f"{reports}/size_wide.txt"):
        module, kind, width, depth, products, *source = line.split(maxsplit=5)
        width, depth, products = int(width), int(depth), int(products)
        source = source[0].strip().split("|")[0] if source else "no source line"
        if kind == "$mem_v2":
            if width * depth < MEMORY_MIN_BITS:
                continue
            what = f"memory {depth} x {width}"
        elif kind == "$macc_v2":
            if products == 0 or width < WIDE_MIN:
                continue
            what = f"multiplier, {width}-bit result"
        else:
            if width < WIDE_MIN:
                continue
            what = f"{kind[1:]}, {width}-bit result"
        key = (unit(module), what, source)
        seen[key] = seen.get(key, 0) + 1
    for (name, what, source), count in sorted(seen.items()):
        print(f"  {name}: {what}, {count} instance(s), {source}")

if __name__ == "__main__":
    main(sys.argv[1], int(sys.argv[2]) if len(sys.argv) > 2 else 10)
