#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
TEST=${TEST:-passthrough}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-7200}
OPT=${OPT:--O1}
GATE_RESULTS=${GATE_RESULTS:?GATE_RESULTS names the synthesis results folder}

root=$(pwd)
mkdir -p "$BUILD"
work=$(cd "$BUILD" && pwd)/gate
netlist=$GATE_RESULTS/1_2_yosys.v
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
mkdir -p "$work/reset" "$work/flat" "$work/obj" "$work/run" "$work/reports"

export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
objcache=""
command -v ccache > /dev/null && objcache=ccache

passed=0 failed=0

# Record the wall time, CPU time and peak memory of one step
timed() {
    local name=$1
    shift
    /usr/bin/time -f "$name: %e s wall, %U s user, %M kB peak" -o "$work/reports/$name.time" "$@"
}
show_time() {
    [[ -s "$work/reports/$1.time" ]] && tail -n 1 "$work/reports/$1.time"
}
verdict() {
    if (( $2 == 0 )); then
        echo "PASS: $1"
        passed=$(( passed + 1 ))
    else
        echo "FAIL: $1 (see $3)"
        failed=$(( failed + 1 ))
    fi
}

if [[ ! -s "$netlist" ]]; then
    echo "gate: FAILED, no netlist at $netlist"
    echo "0 passed, 1 failed"
    exit 1
fi
echo "gate: netlist $netlist"

# Build and run the reset check in Icarus from unknown flip-flop values
log=$work/reset/reset.log
echo "gate: Icarus reset check (log $log)"
status=1
if timed icarus_build iverilog -g2012 -gno-specify -Irtl -s tb_gate_reset -o "$work/reset/sim" \
        "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" $(cat dv/models.f) "$netlist" \
        dv/gate/tb_gate_reset.v > "$work/reset/build.log" 2>&1; then
    show_time icarus_build
    timed icarus_run vvp -n "$work/reset/sim" > "$log" 2>&1
    status=$?
    show_time icarus_run
    grep "^gate:\|^FAILED" "$log"
    (( status == 0 )) && grep -q "^gate: PASSED" "$log" && ! grep -q "FAILED" "$log"
    status=$?
    verdict gate_reset $status "$log"

    # Run it again at the shortest power-up reset of the specification
    log=$work/reset/reset_min.log
    echo "gate: Icarus reset check with a 4-cycle reset (log $log)"
    timed icarus_run_min vvp -n "$work/reset/sim" +RESET_CYCLES=4 > "$log" 2>&1
    status=$?
    show_time icarus_run_min
    grep "^FAILED" "$log" | head -n 20
    (( status == 0 )) && grep -q "^gate: PASSED" "$log" && ! grep -q "FAILED" "$log"
    verdict gate_reset_min $? "$log"

    # Run it again without a reset, where it must name unknown outputs and fail
    log=$work/reset/no_reset.log
    echo "gate: Icarus reset check without a reset, expected to fail (log $log)"
    vvp -n "$work/reset/sim" +RESET_CYCLES=0 > "$log" 2>&1
    status=$?
    grep -m 3 "^FAILED" "$log"
    (( status != 0 )) && grep -q "^FAILED: .* is [xz]" "$log"
    verdict gate_reset_unreset $? "$log"
else
    log=$work/reset/build.log
    tail -n 20 "$log"
    verdict gate_reset 1 "$log"
fi

# Flatten the netlist onto the Liberty functions of the cells
flat=$work/flat/atw_ptp_flat.v
log=$work/flat/yosys.log
echo "gate: Yosys flattens the netlist (log $log)"
rm -f "$flat"
GATE_NETLIST=$netlist GATE_FLAT=$flat GATE_REPORTS=$work/reports \
    timed flatten yosys -q -l "$log" -c dv/gate/flatten.tcl > /dev/null 2>&1
status=$?
show_time flatten
[[ -s "$flat" ]] || status=1
(( status == 0 )) || tail -n 20 "$log"

# Take the headers alone from rtl/, so no RTL module can stand in for a unit
mkdir -p "$work/include"
cp rtl/*.vh "$work/include/"

# Build the small top-level testbench on the netlist, without the bound checkers
dir=$work/obj/top_small
blog=$work/obj/build.log
if (( status == 0 )); then
    echo "gate: Verilator builds tb_top at 2/1/8 on the netlist (log $blog)"
    rm -rf "$dir"
    (cd "$root" && timed verilator_build verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique --timescale 1ns/1ps -I"$work/include" -Idv -Idv/env \
        --top-module tb_top -f dv/gate/files.f "$flat" \
        +define+ATW_TB_PORTS=2 +define+ATW_TB_DOMAINS=1 +define+ATW_TB_FIFO_DEPTH=8 +define+ATW_TB_NODES=1 \
        +define+ATW_TB_SIZES +define+ATW_TB_GATE --no-sched-zero-delay \
        -Mdir "$dir" -o sim -j "$JOBS" --output-groups 0 \
        -MAKEFLAGS "-f $root/scripts/tb_opt.mk OBJCACHE=$objcache OPT_FAST=$OPT OPT_DESIGN=$OPT OPT_SLOW=-O0 OPT_GLOBAL=-O2") \
        > "$blog" 2>&1
    status=$?
    show_time verilator_build
    (( status == 0 )) || tail -n 20 "$blog"

    # Stop if an RTL file went into the build
    if (( status == 0 )) && grep -q 'rtl/atw_[a-z0-9_]*\.v"' "$dir/Vtb_top__verFiles.dat"; then
        echo "gate: an RTL module is in the netlist build"
        status=1
    fi
fi

# Run the top-level test on the netlist
log=$work/run/$TEST.log
if (( status == 0 )); then
    echo "gate: $TEST on the netlist, seed $SEED (log $log)"
    rm -rf "$work/run/$TEST" "$work/pcap"
    mkdir -p "$work/run/$TEST" "$work/pcap"
    (cd "$work/run/$TEST" && timed "run_$TEST" timeout "$TIMEOUT" "$dir/sim" +verilator+rand+reset+2 \
        +TEST="$TEST" +SEED="$SEED" +ROOT="$root" +PCAP_DIR="$work/pcap") > "$log" 2>&1
    status=$?
    show_time "run_$TEST"
    (( status == 124 )) && echo "gate: wall-clock timeout after $TIMEOUT s"
    (( status == 0 )) && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED\|%Error" "$log"
    status=$?
    grep "^TEST \|ERROR" "$log" | head -n 20
else
    [[ -s "$blog" ]] && log=$blog || log=$work/flat/yosys.log
fi
verdict "gate_$TEST" $status "$log"

echo "$passed passed, $failed failed"
(( failed == 0 ))
