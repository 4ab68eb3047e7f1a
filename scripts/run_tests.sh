#!/usr/bin/env bash
# Build and run the tests of dv/tests.list
set -uo pipefail
cd "$(dirname "$0")/.."

TEST=${TEST:-}
SEED=${SEED:-}
HOPS=${HOPS:-}
JOBS=${JOBS:-$(nproc)}
BUILD=${BUILD:-build}
LIST=${LIST:-dv/tests.list}
KNOWN=${KNOWN_LIST:-dv/known_issues.list}
TIMEOUT=${TIMEOUT:-3600}
OPT=${OPT:--O1}
OPT_DESIGN=${OPT_DESIGN:-$OPT}
THREADS=${THREADS:-1}

root=$(pwd)
mkdir -p "$BUILD/logs" "$BUILD/run" "$BUILD/pcap"
build_abs=$(cd "$BUILD" && pwd)

# Share one compiler cache between builds, sizes and mutant copies
export CCACHE_DIR=${CCACHE_DIR:-$build_abs/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR=1
objcache=""
command -v ccache > /dev/null && objcache=ccache

# Sizes of the top-level testbench: ports, domains, FIFO depth
declare -A SIZE=([default]="4 4 16" [small]="2 1 8" [large]="8 4 64")

# Select the lines to run
declare -a names=() configs=() args=()
while read -r name config rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    if [[ -n "$TEST" && " $TEST " != *" $name "* ]]; then
        continue
    fi
    names+=("$name")
    configs+=("$config")
    args+=("$rest")
done < "$LIST"

# A named test may be a line of the long list, which the suite leaves out
if [[ -n "$TEST" && ${#names[@]} -eq 0 && -f dv/tests_long.list ]]; then
    while read -r name config rest; do
        [[ -z "$name" || "$name" == \#* ]] && continue
        [[ " $TEST " == *" $name "* ]] || continue
        names+=("$name")
        configs+=("$config")
        args+=("$rest")
    done < dv/tests_long.list
fi

# A test of tb_top that has no line of its own runs at the default size
if [[ -n "$TEST" && "$TEST" != *" "* && ${#names[@]} -eq 0 ]]; then
    names+=("$TEST")
    configs+=("top")
    args+=("+TEST=$TEST")
fi

# Repeat every top-level line on SEEDS seeds, each line seed x 1000 + n
if [[ -n "${SEEDS:-}" ]]; then
    declare -a r_names=() r_configs=() r_args=()
    for i in "${!names[@]}"; do
        [[ "${configs[$i]}" == top* ]] || continue
        base=$(grep -oE '\+SEED=[0-9]+' <<< "${args[$i]}" | cut -d= -f2)
        for (( n = 1; n <= SEEDS; n++ )); do
            seed=$(( ${base:-0} * 1000 + n ))
            echo "regress: ${names[$i]} seed $seed (make test TEST=${names[$i]} SEED=$seed)"
            r_names+=("${names[$i]}@$seed")
            r_configs+=("${configs[$i]}")
            r_args+=("$(sed -E 's/\+SEED=[0-9]+//' <<< "${args[$i]}") +SEED=$seed")
        done
    done
    names=("${r_names[@]}") configs=("${r_configs[@]}") args=("${r_args[@]}")
fi

# Override the seed and hop count of a single run
for i in "${!names[@]}"; do
    if [[ -n "$SEED" ]]; then
        args[$i]="$(sed -E 's/\+SEED=[0-9]+//' <<< "${args[$i]}") +SEED=$SEED"
    fi
    if [[ -n "$HOPS" ]]; then
        args[$i]="$(sed -E 's/\+HOPS=[0-9]+//' <<< "${args[$i]}") +HOPS=$HOPS"
    fi
done

# Name the object folder, with the thread count of a threaded build
obj_name() {
    local name=${1/:/_}
    if [[ "$1" == top* ]] && (( THREADS > 1 )); then
        name=${name}_t$THREADS
    fi
    echo "$name"
}

# Build one configuration into $BUILD/obj/<config>
build_config() {
    local config=$1 dir=$BUILD/obj/$(obj_name "$1") top files params=() jobs=$2
    case "$config" in
        unit:*)
            top=tb_${config#unit:}
            files=dv/unit/${config#unit:}/files.f
            ;;
        top|top:*)
            local size=${config#top}
            size=${size#:}
            size=${size:-default}
            [[ -n "${SIZE[$size]:-}" ]] || { echo "unknown size $size"; return 1; }
            read -r ports domains depth <<< "${SIZE[$size]}"
            top=tb_top
            files=dv/tb/files.f
            params=(+define+ATW_TB_PORTS=$ports +define+ATW_TB_DOMAINS=$domains
                    +define+ATW_TB_FIFO_DEPTH=$depth)
            (( THREADS > 1 )) && params+=(--threads "$THREADS")
            ;;
        *)
            echo "unknown configuration $config"
            return 1
            ;;
    esac
    mkdir -p "$dir"
    # Keep one object per generated file, so ccache and make -j see small units
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv -Idv/env \
        --top-module "$top" -f "$files" "${params[@]}" \
        -Mdir "$dir" -o sim -j "$jobs" --output-groups 0 \
        -MAKEFLAGS "-f $root/scripts/tb_opt.mk OBJCACHE=$objcache OPT_FAST=$OPT OPT_DESIGN=$OPT_DESIGN OPT_SLOW=-O0 OPT_GLOBAL=$OPT"
}

# Build every configuration, in parallel
declare -A wanted
for config in "${configs[@]}"; do wanted[$config]=1; done
count=${#wanted[@]}
# Give each top-level build every job and a unit build two, because the unit
# builds end within a minute and the top-level builds would otherwise keep
# their small share to the end
declare -A build_pid build_ok
start=$SECONDS
for config in "${!wanted[@]}"; do
    log=$BUILD/logs/build_${config/:/_}.log
    echo "build: $config (log $log)"
    per_build=2
    [[ "$config" == top* ]] && per_build=$JOBS
    build_config "$config" "$per_build" > "$log" 2>&1 &
    build_pid[$config]=$!
done
for config in "${!wanted[@]}"; do
    if wait "${build_pid[$config]}"; then
        build_ok[$config]=1
        echo "build: $config done"
    else
        build_ok[$config]=0
        echo "build: $config FAILED, see $BUILD/logs/build_${config/:/_}.log"
    fi
done
echo "build: $count configurations in $(( SECONDS - start )) s"

# Run one test in its own folder
run_one() {
    local name=$1 config=$2 plusargs=$3 log=$build_abs/logs/$1.log
    local dir=$BUILD/run/$name
    rm -rf "$dir" "$BUILD/pcap/$name"
    mkdir -p "$dir" "$BUILD/pcap/$name"
    if [[ "${build_ok[$config]}" != 1 ]]; then
        echo "build failed for $config" > "$log"
        return 2
    fi
    local binary=$build_abs/obj/$(obj_name "$config")/sim
    # shellcheck disable=SC2086
    (cd "$dir" && timeout "$TIMEOUT" "$binary" +verilator+rand+reset+2 $plusargs \
        +PCAP_DIR="$build_abs/pcap/$name" > "$log" 2>&1)
    local status=$?
    (( status == 124 )) && { echo "wall-clock timeout after $TIMEOUT s" >> "$log"; return 3; }
    (( status == 0 )) && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED\|%Error" "$log"
}

is_known() {
    [[ -f "$KNOWN" ]] && grep -q "^${1%@*} " "$KNOWN"
}

# Run the tests, JOBS at a time
passed=0 failed=0 known=0
declare -A run_pid run_start
report() {
    local i=$1 status=$2 name=${names[$1]}
    local took=$(( SECONDS - run_start[$1] ))
    if (( status == 0 )); then
        echo "PASS: $name (${took} s)"
        passed=$(( passed + 1 ))
    elif is_known "$name"; then
        echo "KNOWN: $name (${took} s, listed in $KNOWN)"
        known=$(( known + 1 ))
    else
        local why="see $BUILD/logs/$name.log"
        (( status == 2 )) && why="build failed, $why"
        (( status == 3 )) && why="wall-clock timeout, $why"
        echo "FAIL: $name (${took} s, $why)"
        failed=$(( failed + 1 ))
    fi
}
running=()
for i in "${!names[@]}"; do
    while (( ${#running[@]} >= JOBS )); do
        done_pid=""
        wait -n -p done_pid
        status=$?
        left=()
        for j in "${running[@]}"; do
            if [[ "${run_pid[$j]}" == "$done_pid" ]]; then
                report "$j" "$status"
            else
                left+=("$j")
            fi
        done
        running=("${left[@]}")
    done
    echo "run: ${names[$i]} ${configs[$i]} ${args[$i]}"
    run_start[$i]=$SECONDS
    run_one "${names[$i]}" "${configs[$i]}" "${args[$i]}" &
    run_pid[$i]=$!
    running+=("$i")
done
for i in "${running[@]}"; do
    wait "${run_pid[$i]}"
    report "$i" $?
done

# Decode the captures of a whole suite
if [[ -z "$TEST" && -z "${SEEDS:-}" ]]; then
    echo "run: pcap_check on $BUILD/pcap"
    if dv/scripts/pcap_check.sh "$BUILD/pcap" > "$BUILD/logs/pcap_check.log" 2>&1; then
        echo "PASS: pcap_check"
        passed=$(( passed + 1 ))
    else
        echo "FAIL: pcap_check (see $BUILD/logs/pcap_check.log)"
        failed=$(( failed + 1 ))
    fi
fi

[[ -n "${SEEDS:-}" ]] && echo "regress: ${#names[@]} runs, $(( failed + known )) failures ($known of them in $KNOWN)"
echo "$passed passed, $failed failed, $known known"
(( failed == 0 ))
