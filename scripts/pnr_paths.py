#!/usr/bin/env python3
# Input-to-output paths of a unit

import argparse
import glob
import os
import subprocess
import sys
import tempfile

SRAM_LIBS = os.path.join(os.environ.get("PDK_ROOT", "/opt/pdk"),
                         "ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib")


def yosys(script):
    subprocess.run(["yosys", "-q", "-p", script], check=True)


def selection(path):
    with open(path) as handle:
        return [line.strip().split("/", 1)[1] for line in handle if line.strip()]


def main():
    parser = argparse.ArgumentParser(
        description="List the outputs of a unit that each input reaches without passing a flop")
    parser.add_argument("unit", help="unit module, for example atw_arith")
    parser.add_argument("-G", dest="params", action="append", default=[],
                        help="parameter as NAME=VALUE, repeated")
    args = parser.parse_args()

    libs = sorted(glob.glob(SRAM_LIBS))
    if not libs:
        print(f"pnr_paths: no SRAM Liberty files match {SRAM_LIBS}", file=sys.stderr)
        return 2
    macros = [os.path.basename(lib).replace("_typ_1p20V_25C.lib", "") for lib in libs]
    read_libs = "".join(f"read_liberty -lib {lib}; " for lib in libs)
    # Stop at flops and at the SRAM macros, whose outputs are registered
    stop = ":-$dff" + "".join(f":-{macro}" for macro in macros)
    params = " ".join(f"-G {param}" for param in args.params)

    with tempfile.TemporaryDirectory() as work:
        print(f"pnr_paths: elaborating {args.unit} {' '.join(args.params)}", file=sys.stderr)
        # Flatten the unit with every flop as a plain $dff
        yosys(read_libs +
              f"read_slang -Irtl --top {args.unit} {params} -f rtl/atw.f; hierarchy -top {args.unit}; "
              "proc; flatten; memory; opt -fast; async2sync; dffunmap; opt_clean; "
              f"select -write {work}/inputs.txt i:*; write_rtlil {work}/flat.il")
        inputs = selection(f"{work}/inputs.txt")

        # Follow each input forward to the outputs
        print(f"pnr_paths: following {len(inputs)} inputs", file=sys.stderr)
        yosys(read_libs + f"read_rtlil {work}/flat.il; " + "; ".join(
            f"select -write {work}/reach{index}.txt w:{name} %co*{stop} o:* %i"
            for index, name in enumerate(inputs)))
        found = 0
        for index, name in enumerate(inputs):
            outputs = sorted(selection(f"{work}/reach{index}.txt"))
            if outputs:
                found += 1
                print(f"{args.unit}: {name} -> {' '.join(outputs)}")
    print(f"pnr_paths: {found} inputs of {args.unit} reach an output", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
