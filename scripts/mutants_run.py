#!/usr/bin/env python3
"""Run every mutant of the table from one schemata build, and the miters of the equivalent rows."""
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants_equiv  # noqa: E402
import mutants_schemata  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
TESTS = "dv/tests.list"

# Leave room for the cycle watchdog, which can take far longer than a passing run
LIMIT_FLOOR = 1800

# Verdicts as the closing line counts them
VERDICTS = {"killed": "killed", "proved equivalent": "proved equivalent (tool)", "waived": "waived",
            "survived": "survived", "not run": "not run", "baseline fails": "baseline fails"}


def rows():
    with open(TABLE) as handle:
        for line in handle:
            if line[:1].isdigit():
                fields = line.rstrip("\n").split("\t")
                ident, path, number, kind, test, old, new = fields[:7]
                yield ident, path, int(number), kind, test, old, new


def waivers():
    """Rows that may survive: "equivalent: what the proof shows" or "waived: why" in the eighth column.

    An equivalent row counts only when its miter in dv/mutants/equiv proves it.
    """
    found = {}
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line[:1].isdigit() and len(fields) > 7 and fields[7].strip():
                kind, _, reason = fields[7].partition(":")
                if kind.strip() not in ("equivalent", "waived") or not reason.strip():
                    sys.exit(f"mutants: row {fields[0]}: eighth column must be 'equivalent: <why>' "
                             "or 'waived: <why>'")
                found[fields[0]] = (kind.strip(), reason.strip())
    return found


def test_lines():
    lines = {}
    with open(TESTS) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                lines[fields[0]] = (fields[1], " ".join(fields[2:]))
    return lines


def newest_source():
    """Modification time of the newest file that goes into a build."""
    newest = 0.0
    for top in ("rtl", "dv", "scripts"):
        for folder, _, names in os.walk(top):
            if "__pycache__" in folder:
                continue
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(folder, name)))
    return newest


def passed_before(build, test, config, plusargs, sources):
    """Seconds of a pass of make test on the current build of the same line, else None."""
    try:
        with open(os.path.join(build, "results", test)) as handle:
            fields = handle.read().split()
        stamp = os.path.getmtime(os.path.join(build, "results", test))
        built = os.path.getmtime(os.path.join(build, "obj", config.replace(":", "_"), "sim"))
    except OSError:
        return None
    if fields[:1] != ["0"] or fields[3:] != [config] + plusargs.split() or not sources < built < stamp:
        return None
    return float(fields[1])


def run_baseline(root, build, out, tests, listed, jobs):
    """Build every configuration and run each test with MUTANT=0."""
    list_file = os.path.join(out, "baseline.list")
    with open(list_file, "w") as handle:
        for test in tests:
            config, plusargs = listed[test]
            handle.write(f"{test} {config} {plusargs} +MUTANT=0\n")
    env = dict(os.environ, TEST=" ".join(tests), BUILD=build, OUT=out, JOBS=str(jobs), LIST=list_file,
               KNOWN_LIST="/dev/null", SEED="", HOPS="", THREADS="")
    process = subprocess.Popen([os.path.join(root, "scripts", "run_tests.sh")], cwd=root, env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    output = []
    for line in process.stdout:
        output.append(line)
        print(f"mutants: {line.rstrip()}", flush=True)
    process.wait()
    output = "".join(output)

    baseline = {}
    for test in tests:
        match = re.search(rf"^(PASS|FAIL): {re.escape(test)} \((\d+) s(.*)\)$", output, re.M)
        if not match:
            baseline[test] = ("FAIL", 0.0, "no result")
        elif match.group(1) == "PASS":
            baseline[test] = ("PASS", float(match.group(2)), "")
        elif "build failed" in match.group(3):
            baseline[test] = ("BUILD", 0.0, f"build of {listed[test][0]} failed")
        elif "timeout" in match.group(3):
            baseline[test] = ("FAIL", float(match.group(2)), "wall-clock timeout")
        else:
            baseline[test] = ("FAIL", float(match.group(2)), first_failure(os.path.join(out, "logs", f"{test}.log")))
    return baseline


def first_failure(log):
    """The first line that tells why a run failed."""
    try:
        with open(log, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return "no log"
    match = re.search(r"(TEST FAILED.*|%Error.*|^ERROR.*)$", text, re.M)
    return match.group(1)[:150] if match else ""


def run_row(row, test, config, plusargs, build, out, limit, root):
    """Run one of a row's tests with +MUTANT=<id>; return verdict, detail and seconds."""
    ident = row[0]
    name = f"mutant_{ident}" if test == row[4] else f"mutant_{ident}_{test}"
    binary = os.path.join(build, "obj", config.replace(":", "_"), "sim")
    folder = os.path.join(out, "run", name)
    log = os.path.join(out, "logs", f"{name}.log")
    pcap = os.path.join(out, "pcap", name)
    shutil.rmtree(folder, ignore_errors=True)
    shutil.rmtree(pcap, ignore_errors=True)
    os.makedirs(folder)
    os.makedirs(pcap)
    # Name the checkout as run_tests.sh does, so a test finds its data files from any build folder
    command = [binary, "+verilator+rand+reset+2"] + plusargs.split() + [f"+ROOT={root}", f"+PCAP_DIR={pcap}",
                                                                           f"+MUTANT={ident}", "+STOP_ON_ERROR"]
    started = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "not run", f"wall-clock timeout after {limit} s, no verdict", time.time() - started
    took = time.time() - started
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = re.search(r"^TEST PASSED", text, re.M) and not re.search(r"TEST FAILED|%Error", text)
    if status == 0 and passed:
        return "survived", f"{test} passes", took
    reason = first_failure(log)
    if "watchdog" in reason:
        how = "cycle watchdog"
    elif "Assertion failed" in reason:
        how = f"assertion, {reason}"
    elif reason:
        how = f"test failure, {reason}"
    elif status == 0:
        how = "test failure, no TEST PASSED line"
    else:
        how = f"simulator exit status {status}"
    return "killed", how, took


def main():
    build = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else "build")
    out = os.path.join(build, "mutants")
    jobs = int(os.environ.get("JOBS", os.cpu_count()))
    root = os.getcwd()
    for folder in ("logs", "run", "pcap"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    started = time.time()
    listed = test_lines()
    waived = waivers()
    if sum(1 for kind, _ in waived.values() if kind == "waived") > 2:
        print("mutants: FAILED, more than two rows are waived", flush=True)
        return 1
    for ident, (kind, _) in sorted(waived.items(), key=lambda item: int(item[0])):
        if kind == "equivalent" and mutants_equiv.harness(ident) is None:
            print(f"mutants: row {ident} is marked equivalent but has no {mutants_equiv.EQUIV}/row_{ident}.sby",
                  flush=True)
    table = list(rows())
    chosen = os.environ.get("ROWS", "").split()
    if chosen:
        table = [row for row in table if row[0] in chosen]

    # With MUTANTS=unit keep only the rows whose test is a unit testbench
    if os.environ.get("MUTANTS") == "unit":
        def unit_only(row):
            return all(listed.get(test, ("",))[0].startswith("unit:") for test in row[4].split(","))
        left = [row for row in table if not unit_only(row)]
        table = [row for row in table if unit_only(row)]
        print(f"mutants: MUTANTS=unit, rows left out: {' '.join(row[0] for row in left)}", flush=True)

    # Place every row, as run_tests.sh does in the schemata copy it builds from
    placed = mutants_schemata.build_copy(os.path.join(root, "rtl"), os.path.join(out, "schemata"),
                                         list(rows()))
    chosen_ids = {row[0] for row in table}
    placed = {ident: where for ident, where in placed.items() if ident in chosen_ids}
    for ident, where in placed.items():
        if isinstance(where, tuple):
            print(f"mutants: row {ident} placed in rtl/{where[0]}:{where[1]} ({where[2]})", flush=True)
        else:
            print(f"mutants: row {ident} NOT PLACED: {where}", flush=True)

    # Prove a row with a miter instead of running its test
    proofs = [row for row in table if mutants_equiv.harness(row[0]) is not None]
    proved_ids = {row[0] for row in proofs}

    # Take a pass of make test on the same build as the baseline, else build
    # and run the test on the unmutated copy
    tests = sorted({test for row in table if row[0] not in proved_ids
                    for test in row[4].split(",") if test in listed})
    baseline = {}
    sources = newest_source()
    for test in tests:
        took = passed_before(build, test, *listed[test], sources)
        if took is not None:
            baseline[test] = ("PASS", took, "")
            print(f"mutants: baseline {test}: PASS in make test on this build", flush=True)
    left = [test for test in tests if test not in baseline]
    print(f"mutants: {len(table)} rows, baseline of {len(left)} tests with MUTANT=0, JOBS={jobs}",
          flush=True)
    if left:
        baseline.update(run_baseline(root, build, out, left, listed, jobs))
    for test in tests:
        status, took, why = baseline[test]
        print(f"mutants: baseline {test}: {status} ({took:.0f} s){' ' + why if why else ''}", flush=True)
    built = time.time()

    # Decide which rows can run
    results = {}
    runnable = []
    for row in table:
        ident, names = row[0], row[4].split(",")
        if ident in proved_ids:
            if not isinstance(placed.get(ident), tuple):
                results[ident] = ("not run", f"not placed in the copy: {placed.get(ident)}", 0.0)
            continue
        missing = [test for test in names if test not in listed]
        broken = [test for test in names if test in listed and baseline[test][0] == "BUILD"]
        failing = [test for test in names if test in listed and baseline[test][0] == "FAIL"]
        if not isinstance(placed.get(ident), tuple):
            results[ident] = ("not run", f"not placed in the copy: {placed.get(ident)}", 0.0)
        elif missing:
            results[ident] = ("not run", f"{' '.join(missing)} has no line in {TESTS}", 0.0)
        elif broken:
            results[ident] = ("not run", baseline[broken[0]][2], 0.0)
        elif failing:
            results[ident] = ("baseline fails", f"{failing[0]}: {baseline[failing[0]][2]}", 0.0)
        else:
            runnable.extend((row, test) for test in names)

    # Run the rows, longest tests first
    runnable.sort(key=lambda job: -baseline[job[1]][1])

    def report(row, result):
        ident, path, test = row[0], row[1], row[4]
        if ident in proved_ids:
            test = "miter"
        verdict, detail, took = result
        if verdict == "survived" and ident in waived and waived[ident][0] == "waived":
            verdict, detail = "waived", f"survived, {waived[ident][1]}"
        results[ident] = (verdict, detail, took)
        unit = os.path.basename(path)[len("atw_"):-len(".v")]
        print(f"mutant {ident} {unit} {test}: {verdict} ({detail}; {took:.0f} s)", flush=True)

    def combine(outcomes):
        """A row is killed by any of its tests and survives only when every test passes."""
        took = sum(outcome[2] for outcome in outcomes.values())
        for verdict in ("killed", "not run"):
            found = [(test, outcome) for test, outcome in sorted(outcomes.items()) if outcome[0] == verdict]
            if found:
                test, outcome = found[0]
                detail = outcome[1] if len(outcomes) == 1 else f"{test}: {outcome[1]}"
                return verdict, detail, took
        return "survived", "; ".join(outcome[1] for outcome in outcomes.values()), took

    for row in table:
        if row[0] in results:
            report(row, results[row[0]])
    pending = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as pool:
        futures = {}
        for row in proofs:
            if row[0] not in results:
                futures[pool.submit(mutants_equiv.prove, root, row, out)] = (row, None)
        for row, test in runnable:
            config, plusargs = listed[test]
            limit = int(max(LIMIT_FLOOR, 3 * baseline[test][1]))
            futures[pool.submit(run_row, row, test, config, plusargs, build, out, limit, root)] = (row, test)
            pending.setdefault(row[0], {})
        for future in concurrent.futures.as_completed(futures):
            row, test = futures[future]
            if test is None:
                report(row, future.result())
                continue
            pending[row[0]][test] = future.result()
            if len(pending[row[0]]) == len(row[4].split(",")):
                report(row, combine(pending[row[0]]))

    # Summarize, every verdict of the runner in a fixed order
    counts = {verdict: 0 for verdict in VERDICTS}
    for verdict, _, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{count} {VERDICTS.get(verdict, verdict)}" for verdict, count in counts.items()
                        if count or verdict in ("killed", "proved equivalent", "waived", "survived"))
    finished = time.time()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {summary} of {len(table)} rows", flush=True)
    print(f"mutants: build and baseline {built - started:.0f} s, rows {finished - built:.0f} s, "
          f"total {finished - started:.0f} s with JOBS={jobs}, {usage.ru_utime + usage.ru_stime:.0f} s of CPU",
          flush=True)
    bad = [ident for ident, (verdict, _, _) in sorted(results.items(), key=lambda item: int(item[0]))
           if verdict not in ("killed", "proved equivalent", "waived")]
    if counts["waived"] > 2:
        print(f"mutants: FAILED, {counts['waived']} rows waived, at most two may be", flush=True)
        return 1
    if bad or not table:
        print(f"mutants: FAILED, rows neither killed, proved equivalent nor waived: {' '.join(bad)}",
              flush=True)
        return 1
    print("mutants: passed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
