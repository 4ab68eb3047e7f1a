#!/usr/bin/env python3
"""Prove mutant rows equivalent with a SymbiYosys miter of the original and the mutated unit."""
import json
import os
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants_schemata  # noqa: E402

EQUIV = "dv/mutants/equiv"
FF_TYPES = re.compile(r"^\$(_.*DFF.*_|.*dff.*|.*dlatch.*)$")


def harness(ident):
    """The row's .sby file, or None when the row has no proof."""
    path = os.path.join(EQUIV, f"row_{ident}.sby")
    return path if os.path.exists(path) else None


def mutated_copy(root, row, folder):
    """Write the unit file with the row's fault and the module renamed <module>_mutant."""
    _, path, number, _, _, old, new = row
    rtl = os.path.join(root, "rtl")
    name, index = mutants_schemata.locate(rtl, path, number, old)
    with open(os.path.join(rtl, name)) as handle:
        lines = handle.readlines()
    start, end, inserted = mutants_schemata.change_span(lines[index], old, new)
    lines[index] = lines[index][:start] + inserted + lines[index][end:]
    text = "".join(lines)
    module = re.search(r"^\s*module\s+(\w+)", text, re.M).group(1)
    text = re.sub(rf"^(\s*module\s+){module}\b", rf"\g<1>{module}_mutant", text, count=1, flags=re.M)
    target = os.path.join(folder, f"{module}_mutant.v")
    with open(target, "w") as handle:
        handle.write(text)
    return name, index + 1, target


def shared_state(folder, script_lines, top, unequal):
    """Split the registers of gold into those the fault can reach and the rest.

    A Yosys run of the script up to its first "script" line lists every register. Those
    outside the fan-out of the registers that the harness names as unequal go into
    shared_state.ys as an equiv_add with their twin in gate, so that Yosys proves them
    equal by induction and merges the copies. The others that the harness does not name
    are asserted equal in state_equal.svh and proved with the outputs. Every register
    starts equal in both copies.
    """
    commands = []
    for line in script_lines:
        if line.startswith("script "):
            break
        commands.append(line)
    commands.append("write_json state.json")
    log = os.path.join(folder, "state.log")
    with open(log, "w") as handle:
        status = subprocess.call(["yosys", "-q", "-p", "; ".join(commands)], cwd=folder,
                                 stdout=handle, stderr=subprocess.STDOUT)
    if status != 0:
        raise RuntimeError(f"yosys could not list the state, see {log}")
    with open(os.path.join(folder, "state.json")) as handle:
        design = json.load(handle)["modules"][top]
    nets = design["netnames"]

    # Registers of gold by name
    owner = {}
    for net, info in nets.items():
        if not info.get("hide_name"):
            for bit in info["bits"]:
                owner.setdefault(bit, set()).add(net)
    registers = set()
    for cell in design["cells"].values():
        if FF_TYPES.match(cell["type"]):
            for bit in cell["connections"].get("Q", []):
                registers.update(net for net in owner.get(bit, ()) if net.startswith("gold."))

    # Follow every bit that the named registers drive
    def named(name):
        local = name[len("gold."):]
        return any(local == other or local.startswith((f"{other}[", f"{other}.")) for other in unequal)

    fanout = {}
    for cell in design["cells"].values():
        directions = cell.get("port_directions", {})
        inputs = [bit for port, bits in cell["connections"].items() if directions.get(port) == "input"
                  for bit in bits if isinstance(bit, int)]
        outputs = [bit for port, bits in cell["connections"].items() if directions.get(port) == "output"
                   for bit in bits if isinstance(bit, int)]
        for bit in inputs:
            fanout.setdefault(bit, []).extend(outputs)
    start = {bit for name in registers if named(name) for bit in nets[name]["bits"]}
    if unequal and not start:
        raise RuntimeError("no register of gold has the names the harness gives as unequal")
    reached, work = set(start), list(start)
    while work:
        for bit in fanout.get(work.pop(), ()):
            if bit not in reached:
                reached.add(bit)
                work.append(bit)

    shared = asserted = 0
    with open(os.path.join(folder, "shared_state.ys"), "w") as merge, \
            open(os.path.join(folder, "state_equal.svh"), "w") as check:
        merge.write(f"cd {top}\n")
        for name in sorted(registers):
            twin = "gate." + name[len("gold."):]
            if twin not in nets or "$" in name:
                continue
            if not reached & set(nets[name]["bits"]):
                merge.write(f"equiv_add {quote(name)} {quote(twin)}\n")
                shared += 1
                continue
            check.write(f"always @(*) if (start) assume ({name} == {twin});\n")
            if not any(named(other) and set(nets[other]["bits"]) & set(nets[name]["bits"])
                       for other in registers):
                check.write(f"always @(*) if (!start) assert ({name} == {twin});\n")
                asserted += 1
        merge.write("cd ..\n")
    return shared, asserted


def quote(name):
    """A wire name as a Yosys command takes it."""
    return "\\" + name if re.search(r"[^\w.$]", name) else name


def prove(root, row, out, limit=1800):
    """Run the row's miter; return verdict, detail and seconds."""
    ident = row[0]
    started = time.time()
    sby = harness(ident)
    if sby is None:
        return "no proof", f"no {EQUIV}/row_{ident}.sby", 0.0
    folder = os.path.join(out, "equiv", f"row_{ident}")
    os.makedirs(folder, exist_ok=True)
    try:
        name, line, mutant = mutated_copy(root, row, folder)
    except mutants_schemata.PlacementError as error:
        return "not run", f"proof: {error}", 0.0

    # Fill in the checkout and copy the harness next to the mutated unit
    with open(sby) as handle:
        text = handle.read().replace("@ROOT@", root).replace("@MUTANT@", mutant).replace("@HERE@", folder)
    source = os.path.join(EQUIV, f"row_{ident}.sv")
    with open(source) as handle:
        harness_text = handle.read()
    with open(os.path.join(folder, f"row_{ident}.sv"), "w") as handle:
        handle.write(harness_text)
    with open(os.path.join(folder, f"row_{ident}.sby"), "w") as handle:
        handle.write(text)
    top = re.search(r"^\s*module\s+(\w+)", harness_text, re.M).group(1)
    unequal = re.findall(r"^\s*//\s*unequal:\s*(\S+)", harness_text, re.M)
    script = text.split("[script]", 1)[1].split("\n[", 1)[0].splitlines()
    try:
        with open(os.path.join(folder, "state_equal.svh"), "w") as handle:
            handle.write("")
        shared, asserted = shared_state(folder, [entry.strip() for entry in script], top, unequal)
    except RuntimeError as error:
        return "not run", f"proof: {error}", time.time() - started

    log = os.path.join(folder, "sby.log")
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", f"row_{ident}.sby"], cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "not run", f"proof ran out of its {limit} s, no verdict", time.time() - started
    with open(log, errors="replace") as handle:
        status = re.findall(r"DONE \((\w+), rc=", handle.read())
    took = time.time() - started
    where = f"rtl/{name}:{line}, {shared} registers merged, {asserted} asserted equal"
    if status and status[-1] == "PASS":
        return "proved equivalent", f"miter passes, {where}", took
    return "survived", f"miter {status[-1] if status else 'ERROR'}, {where}, see {log}", took


def main():
    import mutants_run
    build = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else "build")
    chosen = sys.argv[2:]
    out = os.path.join(build, "mutants")
    root = os.getcwd()
    bad = 0
    for row in mutants_run.rows():
        if (chosen and row[0] not in chosen) or harness(row[0]) is None:
            continue
        verdict, detail, took = prove(root, row, out)
        print(f"mutant {row[0]} proof: {verdict} ({detail}; {took:.0f} s)", flush=True)
        bad += verdict != "proved equivalent"
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
