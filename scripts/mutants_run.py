#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import os
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
ENABLED = "dv/mutants/enabled_tests.list"


def rows():
    with open(TABLE) as handle:
        for line in handle:
            if line[:1].isdigit():
                ident, path, number, kind, test, old, new = line.rstrip("\n").split("\t")
                yield ident, path, int(number), kind, test, old, new


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build/mutants"
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split()[0] for line in handle if line.strip() and line[0] != "#"}
    killed = survived = 0
    for ident, path, number, kind, test, old, new in rows():
        if test not in enabled:
            print(f"mutant {ident}: {path}:{number} not enabled, its test {test} does not pass yet")
            continue
        copy = os.path.join(build, ident)
        shutil.rmtree(copy, ignore_errors=True)
        os.makedirs(copy)
        for item in ("rtl", "dv", "scripts", "Makefile"):
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(copy, item))
            else:
                shutil.copy(item, copy)
        target = os.path.join(copy, path)
        with open(target) as handle:
            lines = handle.readlines()
        if number > len(lines) or lines[number - 1].strip() != old:
            print(f"mutant {ident}: {path}:{number} line gone")
            survived += 1
            continue
        lines[number - 1] = lines[number - 1].replace(old, new)
        with open(target, "w") as handle:
            handle.writelines(lines)
        result = subprocess.run(["make", "-s", "test", f"TEST={test}", "BUILD=build"],
                                cwd=copy, capture_output=True, text=True)
        output = result.stdout + result.stderr
        log_path = os.path.join(copy, "build", "logs", f"{test}.log")
        log = open(log_path).read() if os.path.exists(log_path) else "build failed"
        if log.startswith("build failed"):
            verdict = "does not build"
            survived += 1
        elif f"FAIL: {test}" in output:
            verdict = "killed"
            killed += 1
        else:
            verdict = "SURVIVED"
            survived += 1
        print(f"mutant {ident}: {path}:{number} [{kind}] {test}: {verdict}")
    print(f"mutants: {killed} killed, {survived} not killed")
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
