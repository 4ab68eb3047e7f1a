#!/usr/bin/env python3
"""Coverage report of rtl/ from merged Verilator coverage data."""
import argparse
import fnmatch
import glob
import os
import re
import sys

TARGET = 90.0

# Architecture units, each a list of file name patterns
UNITS = [
    ("port RX", ["atw_port_rx", "atw_rx_parse", "atw_desc_store"]),
    ("TSU", ["atw_tsu*"]),
    ("port TX", ["atw_port_tx", "atw_tx_*"]),
    ("editor", ["atw_edit*"]),
    ("clocks", ["atw_clk*", "atw_interval_step"]),
    ("peer delay", ["atw_pdelay*"]),
    ("sync", ["atw_sync*"]),
    ("BMCA", ["atw_bmca*", "atw_pick_lowest"]),
    ("servo", ["atw_servo*"]),
    ("monitor", ["atw_mon"]),
    ("timing I/O", ["atw_io*"]),
    ("arith", ["atw_arith"]),
    ("regs", ["atw_regs", "atw_count_store"]),
    ("trace", ["atw_trace"]),
    ("top", ["atw_ptp", "atw_port", "atw_eng_front"]),
    ("wrappers", ["atw_fifo", "atw_ram_*", "atw_cdc_sync", "atw_crc32_16", "atw_rr_arb"]),
    ("shared", ["atw_*.vh"]),
]

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\b", re.MULTILINE)


class ReportError(Exception):
    pass


def unit_of(name):
    for unit, patterns in UNITS:
        for pattern in patterns:
            if fnmatch.fnmatchcase(name, pattern if "." in pattern else pattern + ".v"):
                return unit
    raise ReportError(f"{name} belongs to no unit")


def line_set(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Yield (fields, count) for every point of a coverage file."""
    with open(path, encoding="utf-8") as handle:
        head = handle.readline().rstrip("\n")
        if head != "# SystemC::Coverage-3":
            raise ReportError(f"{path}: not a Verilator coverage file ({head!r})")
        for number, text in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)", text.rstrip("\n"))
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line {text.rstrip()!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise ReportError(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            for key in ("f", "l", "page"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without {key!r}")
            yield fields, int(match.group(2))


def read_exclusions(path):
    """Return [(file or 'point', lines or name, reason)] from the exclusion file."""
    rows = []
    if not path:
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise ReportError(f"{path}:{number}: an exclusion needs a file, a range and a reason")
            where, what, reason = parts
            if where == "point":
                rows.append(("point", what, reason))
            elif what == "all":
                rows.append((os.path.basename(where), None, reason))
            elif re.fullmatch(r"\d+(-\d+)?", what):
                rows.append((os.path.basename(where), line_set(what), reason))
            else:
                raise ReportError(f"{path}:{number}: unparsed range {what!r}")
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else None


def shown(hit, total):
    value = percent(hit, total)
    return f"{hit:>6}/{total:<6} " + ("   n/a" if value is None else f"{value:5.1f} %")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--dv", default="dv")
    parser.add_argument("--exclude")
    args = parser.parse_args()

    lines = {}
    branches = {}
    users = {}
    for fields, count in read_points(args.data):
        kind = fields["page"].split("/")[0]
        if kind == "v_user":
            name = fields.get("o", "")
            users[name] = users.get(name, 0) + count
            continue
        if kind not in ("v_line", "v_branch"):
            continue
        folder, name = os.path.split(fields["f"])
        if os.path.basename(folder) != "rtl" or not name.endswith((".v", ".vh")):
            continue
        for line in line_set(fields.get("S") or fields["l"]):
            lines[(name, line)] = lines.get((name, line), 0) + count
        if kind == "v_branch":
            key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count

    # Drop the excluded lines and branches
    exclusions = read_exclusions(args.exclude)
    excluded_points = {}
    excluded_files = {}
    for where, what, reason in exclusions:
        if where == "point":
            if what not in users:
                raise ReportError(f"exclusion names no cover point: {what}")
            excluded_points[what] = reason
            continue
        if what is None:
            if any(key[0] == where for key in lines):
                raise ReportError(f"{where} has coverage points, exclude line ranges of it instead")
            excluded_files[where] = reason
            continue
        gone = [key for key in lines if key[0] == where and key[1] in what]
        if not gone:
            raise ReportError(f"exclusion matches no line: {where} {min(what)}-{max(what)}")
        for key in gone:
            del lines[key]
        for key in [key for key in branches if key[0] == where and key[1] in what]:
            del branches[key]

    # Sum per file and per unit
    files = sorted(os.path.basename(path) for path in glob.glob(os.path.join(args.rtl, "*.v")))
    if not files:
        raise ReportError(f"no rtl/*.v files in {args.rtl}")
    files += sorted({name for name, _ in lines if name.endswith(".vh")})
    per_file = {name: [0, 0, 0, 0] for name in files}
    for (name, _), count in lines.items():
        if name not in per_file:
            raise ReportError(f"coverage names {name}, which is not in {args.rtl}")
        per_file[name][0] += count > 0
        per_file[name][1] += 1
    for (name, *_), count in branches.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1
    errors = [f"{name}: no line or branch point in the data" for name, sums in per_file.items()
              if sums[1] == 0 and name not in excluded_files]

    per_unit = {unit: [0, 0, 0, 0] for unit, _ in UNITS}
    members = {unit: [] for unit, _ in UNITS}
    for name, sums in per_file.items():
        unit = unit_of(name)
        members[unit].append(name)
        per_unit[unit] = [a + b for a, b in zip(per_unit[unit], sums)]
    errors += [f"unit {unit} has no file" for unit, names in members.items() if not names]

    print(f"{'file':<24} {'unit':<11} {'lines':>20} {'branches':>20}")
    for name, (lh, lt, bh, bt) in per_file.items():
        if name in excluded_files:
            print(f"{name:<24} {unit_of(name):<11} excluded: {excluded_files[name]}")
            continue
        print(f"{name:<24} {unit_of(name):<11} {shown(lh, lt)} {shown(bh, bt)}")
    print()

    missed = []
    print(f"{'unit':<11} {'lines':>20} {'branches':>20}  target {TARGET:.0f} %")
    for unit, (lh, lt, bh, bt) in per_unit.items():
        low = [what for what, hit, total in (("lines", lh, lt), ("branches", bh, bt))
               if total and percent(hit, total) < TARGET]
        if low:
            missed.append(unit)
        print(f"{unit:<11} {shown(lh, lt)} {shown(bh, bt)}  "
              f"{'MISSED (' + ', '.join(low) + ')' if low else 'met'}")
    total = [sum(column) for column in zip(*per_unit.values())]
    print(f"{'all':<11} {shown(total[0], total[1])} {shown(total[2], total[3])}")
    print()

    # Every cover label of dv/ must be in the data
    declared = set()
    for path in glob.glob(os.path.join(args.dv, "**", "*.sv"), recursive=True):
        with open(path, encoding="utf-8") as handle:
            declared.update(COVER_LABEL.findall(handle.read()))
    errors += [f"cover point {name} is declared in dv/ but not in the data"
               for name in sorted(declared - set(users))]

    zero = []
    print(f"{'cover point':<40} {'count':>10}")
    for name in sorted(users):
        note = ""
        if name in excluded_points:
            note = "  excluded: " + excluded_points[name]
        elif users[name] == 0:
            zero.append(name)
            note = "  NOT HIT"
        print(f"{name:<40} {users[name]:>10}{note}")
    hit = sum(1 for name in users if users[name] > 0)
    print(f"cover points hit: {hit} of {len(users)}, {len(excluded_points)} excluded")
    print()

    for error in errors:
        print(f"coverage: ERROR {error}")
    if errors:
        return 2
    if missed:
        print(f"coverage: units below {TARGET:.0f} %: {', '.join(missed)}")
    if zero:
        print(f"coverage: cover points never hit: {', '.join(zero)}")
    if missed or zero:
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: ERROR {error}")
        sys.exit(2)
