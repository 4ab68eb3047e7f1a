#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
TESTS = "dv/tests.list"
COPY_ITEMS = ("rtl", "dv", "scripts", "Makefile")


def rows():
    with open(TABLE) as handle:
        for line in handle:
            if line[:1].isdigit():
                ident, path, number, kind, test, old, new = line.rstrip("\n").split("\t")
                yield ident, path, int(number), kind, test, old, new


def test_lines():
    names = {}
    with open(TESTS) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                names[fields[0]] = fields[1]
    return names


def run_suite(tree, build, test, jobs, timeout):
    """Run one test with the project runner; return PASS, FAIL, BUILD or TIMEOUT."""
    env = dict(os.environ, TEST=test, BUILD=build, JOBS=str(jobs), TIMEOUT=str(timeout),
               KNOWN_LIST="/dev/null", SEED="", HOPS="")
    started = time.time()
    result = subprocess.run(["scripts/run_tests.sh"], cwd=tree, env=env,
                            capture_output=True, text=True)
    took = time.time() - started
    output = result.stdout + result.stderr
    if f"PASS: {test} " in output:
        return "PASS", took
    if "build failed" in output:
        return "BUILD", took
    if "wall-clock timeout" in output:
        return "TIMEOUT", took
    return "FAIL", took


def run_baseline(root, folder, tests, listed, jobs):
    """Run every row's test once on the unmutated design, sharing the builds."""
    make_copy(root, folder)
    env = dict(os.environ, TEST=" ".join(test for test in tests if test in listed),
               BUILD="build", JOBS=str(jobs), KNOWN_LIST="/dev/null", SEED="", HOPS="")
    result = subprocess.run(["scripts/run_tests.sh"], cwd=folder, env=env,
                            capture_output=True, text=True)
    output = result.stdout + result.stderr
    baseline = {}
    for test in tests:
        match = re.search(rf"^(PASS|FAIL): {re.escape(test)} \((\d+) s(.*)\)$", output, re.M)
        if test not in listed:
            baseline[test] = ("MISSING", 0.0)
        elif not match:
            baseline[test] = ("FAIL", 0.0)
        elif match.group(1) == "PASS":
            baseline[test] = ("PASS", float(match.group(2)))
        elif "build failed" in match.group(3):
            baseline[test] = ("BUILD", 0.0)
        elif "timeout" in match.group(3):
            baseline[test] = ("TIMEOUT", 0.0)
        else:
            baseline[test] = ("FAIL", float(match.group(2)))
        print(f"mutants: baseline {test}: {baseline[test][0]} ({baseline[test][1]:.0f} s)", flush=True)
    return baseline


def squeeze(text):
    return re.sub(r"\s+", "", text)


def locate(lines, number, old):
    """Find the row's line, ignoring white space: at its number, else the nearest copy."""
    found = [index + 1 for index, text in enumerate(lines) if squeeze(text) == squeeze(old)]
    if not found:
        return None
    return min(found, key=lambda candidate: abs(candidate - number))


def mutate(text, old, new):
    """Apply the row's change to a line that may differ from it in white space only."""
    if old in text:
        return text.replace(old, new, 1)
    indent = text[:len(text) - len(text.lstrip())]
    return indent + new + "\n"


def make_copy(root, copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY_ITEMS:
        source = os.path.join(root, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        else:
            shutil.copy(source, copy)


def main():
    build = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else "build/mutants")
    jobs = int(os.environ.get("JOBS", os.cpu_count()))
    root = os.getcwd()
    os.makedirs(build, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    listed = test_lines()
    table = list(rows())
    chosen = os.environ.get("ROWS", "").split()
    if chosen:
        table = [row for row in table if row[0] in chosen]

    # With MUTANTS=unit run only the rows whose test has a unit testbench
    if os.environ.get("MUTANTS") == "unit":
        left = [row for row in table if not listed.get(row[4], "").startswith("unit:")]
        table = [row for row in table if listed.get(row[4], "").startswith("unit:")]
        print(f"mutants: MUTANTS=unit, {len(left)} rows of top-level tests are not run: "
              + " ".join(row[0] for row in left))

    # Check that every row's test passes on the unmutated design
    tests = sorted({row[4] for row in table})
    print(f"mutants: {len(table)} rows, baseline run of {len(tests)} tests")
    baseline = run_baseline(root, os.path.join(build, "base"), tests, listed, jobs)

    # Apply and run every row whose test passes
    def run_row(row):
        ident, path, number, kind, test, old, new = row
        unit = os.path.basename(path)[len("atw_"):-len(".v")]
        where = f"row {ident} unit {unit} {path}:{number} [{kind}] {test}"
        status, _ = baseline[test]
        if status == "MISSING":
            return "not run", f"{where}: test {test} is not in {TESTS}"
        if status != "PASS":
            return "not run", f"{where}: test {test} does not pass on the unmutated design ({status})"
        copy = os.path.join(build, ident)
        make_copy(root, copy)
        target = os.path.join(copy, path)
        with open(target) as handle:
            lines = handle.readlines()
        line = locate(lines, number, old)
        if line is None:
            return "line gone", f"{where}: line gone"
        moved = f" (now line {line})" if line != number else ""
        lines[line - 1] = mutate(lines[line - 1], old, new)
        with open(target, "w") as handle:
            handle.writelines(lines)
        limit = int(max(600, 3 * baseline[test][1]))
        verdict, took = run_suite(copy, "build", test, 2, limit)
        text = {"FAIL": "killed", "PASS": "SURVIVED", "BUILD": "does not build, not killed",
                "TIMEOUT": f"wall-clock timeout after {limit} s, not killed"}[verdict]
        if verdict == "FAIL":
            shutil.rmtree(copy, ignore_errors=True)
        return text, f"{where}{moved}: {text} ({took:.0f} s)"

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs // 2)) as pool:
        for verdict, message in pool.map(run_row, table):
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"mutant {message}", flush=True)

    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    return 0 if table and counts.get("killed", 0) == len(table) else 1


if __name__ == "__main__":
    sys.exit(main())
