#!/usr/bin/env python3
"""Draw the mutant table once: 30 one-line faults across the RTL units.

The rows are deliberate test bugs. scripts/mutants_run.py selects each one by
+MUTANT=<id> in a schemata copy of rtl/, and the test named in its row must
catch it. The table is drawn once and committed before any run; later draws
only add rows (--add N, optionally --unit NAME to draw from one unit).
"""
import os
import random
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
COUNT = 30

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r" >= ", " > "), (r" > ", " >= "),
    (r" < ", " <= "), (r" \+ ", " - "), (r" - ", " + "), (r" & ", " | "),
    (r" \| ", " & "), (r"~", ""),
]

# Test that must catch a fault in each unit
UNIT_TEST = {
    "arith": "arith", "clk": "clk", "clk_dom": "clk", "servo": "servo",
    "trace": "trace", "servo_dom": "servo", "bmca_cmp": "bmca", "sync_offset": "relay",
    "regs": "passthrough", "port_rx": "passthrough",
    "rx_parse": "passthrough", "tsu": "passthrough", "tsu_rx": "passthrough",
    "tsu_tx": "pdelay", "tsu_add": "passthrough", "port_tx": "relay",
    "tx_build": "relay", "edit": "relay", "edit_calc": "relay",
    "pdelay": "pdelay", "pdelay_regs": "pdelay", "sync": "relay",
    "sync_regs": "relay", "bmca": "bmca", "bmca_regs": "bmca",
    "mon": "mon", "io": "io_out", "io_gen": "gate",
    "eng_front": "relay", "sync_seq": "relay", "sync_calc": "relay", "sync_relay": "relay",
    "sync_slave": "relay", "sync_tx": "relay", "pdelay_seq": "pdelay",
    "pdelay_calc": "pdelay", "pdelay_select": "pdelay_select", "edit_rate": "edit",
    "edit_regs": "edit", "bmca_rx": "bmca", "bmca_tx": "bmca",
    "fifo": "passthrough", "crc32_16": "passthrough", "rr_arb": "arith",
    "tx_store": "relay", "tx_stage": "relay",
    "tsu_store": "tsu",
}

CONTROL = re.compile(r"\b(if|case|else)\b|_state|state_|\?")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|"
                  r"module|endmodule|genvar|integer|\.|assert|\$)")


def candidates():
    rows = []
    for name in sorted(os.listdir("rtl")):
        if not (name.startswith("atw_") and name.endswith(".v")):
            continue
        unit = name[4:-2]
        if unit not in UNIT_TEST:
            continue
        with open(os.path.join("rtl", name)) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                if SKIP.match(line) or "//" in line:
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, line):
                        new = re.sub(pattern, replacement, line, count=1)
                        kind = "control" if CONTROL.search(line) else "data"
                        rows.append((unit, name, number, line, new, kind))
                        break
    return rows


def main():
    if os.path.exists(TABLE) and "--add" not in sys.argv:
        sys.exit(f"{TABLE} exists; rows are only added with --add N")
    count = COUNT
    if "--add" in sys.argv:
        count = int(sys.argv[sys.argv.index("--add") + 1])
    # Draw only from one unit, for rows that cover a new unit
    only = sys.argv[sys.argv.index("--unit") + 1] if "--unit" in sys.argv else None
    random.seed(20261220 + count)
    taken = set()
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            taken = {(fields[1], fields[5]) for fields in
                     (line.rstrip("\n").split("\t") for line in handle if line[:1].isdigit())}
    pool = [row for row in candidates() if ("rtl/" + row[1], row[3].strip()) not in taken
            and (only is None or row[0] == only)]
    print(f"mutants: {len(pool)} candidate lines")

    # Draw half control and half data lines, spreading over the units
    picked = []
    for kind in ("control", "data"):
        lines = [row for row in pool if row[5] == kind]
        shuffled = subprocess.run(
            ["shuf", "--random-source=/dev/zero"],
            input="\n".join(str(index) for index in range(len(lines))),
            capture_output=True, text=True, check=True).stdout.split()
        by_unit = {}
        for index in shuffled:
            row = lines[int(index)]
            by_unit.setdefault(row[0], []).append(row)
        units = sorted(by_unit)
        random.shuffle(units)
        share = count // 2 if kind == "control" else count - count // 2
        while len([r for r in picked if r[5] == kind]) < share and units:
            for unit in list(units):
                if not by_unit[unit]:
                    units.remove(unit)
                    continue
                picked.append(by_unit[unit].pop(0))
                if len([r for r in picked if r[5] == kind]) == share:
                    break

    start = 1
    mode = "a" if os.path.exists(TABLE) else "w"
    if mode == "a":
        with open(TABLE) as handle:
            start = 1 + max((int(line.split("\t")[0]) for line in handle if line[:1].isdigit()),
                            default=0)
    with open(TABLE, mode) as handle:
        if mode == "w":
            handle.write("# Deliberate test bugs: one-line RTL faults, each selected by +MUTANT=<id>"
                         " in a schemata copy, never in rtl/\n")
            handle.write("# id\tfile\tline\tkind\ttest\told\tnew\twaiver (optional)\n")
        for offset, (unit, name, number, old, new, kind) in enumerate(picked):
            handle.write(f"{start + offset}\trtl/{name}\t{number}\t{kind}\t"
                         f"{UNIT_TEST[unit]}\t{old.strip()}\t{new.strip()}\n")
    print(f"mutants: wrote {len(picked)} rows to {TABLE}")


if __name__ == "__main__":
    main()
