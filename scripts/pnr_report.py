#!/usr/bin/env python3
# Unit layout report

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
NETS = re.compile(r"^nets routed (\d+) unrouted (\d+)$")
CORNER = re.compile(r"^corner (\w+) (setup|hold) worst (-?[0-9.]+|inf|-inf) total (-?[0-9.]+)$")


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path


def metric(path, key):
    data = json.loads(need(path).read_text())
    if key not in data:
        raise ReportError(f"{path} has no metric {key}")
    return data[key]


def wall_seconds(log_dir):
    # Add up the stage logs, which the flow runs one after another
    logs = sorted(p for p in log_dir.glob("*.log") if not p.name.endswith(".tmp.log"))
    if not logs:
        raise ReportError(f"no stage logs in {log_dir}")
    total = 0.0
    for log in logs:
        lines = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{log} has no elapsed time")
        for line in lines:
            match = ELAPSED.match(line)
            if not match:
                raise ReportError(f"{log}: cannot parse '{line}'")
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def summary(path):
    # Read the net count and the slack of every corner
    nets = None
    timing = {}
    for line in need(path).read_text().splitlines():
        if not line.strip():
            continue
        match = NETS.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = CORNER.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        corner, check, worst, total = match.groups()
        timing[(corner, check)] = (float(worst), float(total))
    if nets is None:
        raise ReportError(f"{path} has no net count")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                raise ReportError(f"{path} has no {check} slack at the {corner} corner")
    return nets, timing


def unit_row(work, unit, size):
    logs = work / "logs" / PLATFORM / unit / size
    reports = work / "reports" / PLATFORM / unit / size
    need(reports / "5_route_drc.rpt")
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    final = logs / "6_report.json"
    cells = int(metric(final, "finish__design__instance__count__stdcell"))
    area = float(metric(final, "finish__design__instance__area__stdcell"))
    macros = int(metric(final, "finish__design__instance__count__macros"))
    utilization = float(metric(final, "finish__design__instance__utilization"))
    (routed, unrouted), timing = summary(reports / "6_unit_summary.rpt")
    seconds = wall_seconds(logs)
    passed = (unrouted == 0 and drc == 0 and
              all(worst >= 0.0 for worst, _ in timing.values()))
    return {
        "unit": unit, "size": size, "routed": routed, "unrouted": unrouted, "drc": drc,
        "timing": timing, "cells": cells, "macros": macros, "area": area,
        "utilization": utilization, "seconds": seconds, "passed": passed,
    }


def print_table(rows):
    head = ["unit", "size", "nets", "unrouted", "DRC"]
    for corner in CORNERS:
        head += [f"{corner} setup WNS/TNS", f"{corner} hold WNS/TNS"]
    head += ["cells", "macros", "area um2", "util", "wall", "result"]
    table = [head]
    for row in rows:
        line = [row["unit"], row["size"], str(row["routed"]), str(row["unrouted"]), str(row["drc"])]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst, total = row["timing"][(corner, check)]
                line.append(f"{worst:.3f}/{total:.3f}")
        minutes = round(row["seconds"] / 60)
        line += [str(row["cells"]), str(row["macros"]), f"{row['area']:.0f}",
                 f"{100 * row['utilization']:.1f} %", f"{minutes // 60}:{minutes % 60:02d}",
                 "pass" if row["passed"] else "FAIL"]
        table.append(line)
    widths = [max(len(line[i]) for line in table) for i in range(len(head))]
    for number, line in enumerate(table):
        print("| " + " | ".join(cell.ljust(width) for cell, width in zip(line, widths)) + " |")
        if number == 0:
            print("| " + " | ".join("-" * width for width in widths) + " |")


def main():
    parser = argparse.ArgumentParser(description="Print the layout results of Atwater-PTP units")
    parser.add_argument("--work", required=True, type=Path, help="flow work folder, $(BUILD)/pnr")
    parser.add_argument("--size", default="default", help="size of a unit named without one")
    parser.add_argument("units", nargs="+", help="unit modules with an optional size, atw_port:small")
    args = parser.parse_args()

    # Read every unit, so that one missing report does not hide the others
    rows = []
    missing = []
    for name in args.units:
        unit, _, size = name.partition(":")
        size = size or args.size
        print(f"pnr_report: reading {unit} at size {size}", file=sys.stderr)
        try:
            rows.append(unit_row(args.work, unit, size))
        except (ReportError, ValueError) as error:
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            missing.append(unit)
    if rows:
        print_table(rows)
    failed = [row["unit"] for row in rows if not row["passed"]]
    if failed:
        print(f"pnr_report: FAILED: {' '.join(failed)}", file=sys.stderr)
    if missing:
        print(f"pnr_report: FAILED, no complete reports: {' '.join(missing)}", file=sys.stderr)
    if failed or missing:
        return 1
    print("pnr_report: every unit routed without violations and met timing at every corner",
          file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
