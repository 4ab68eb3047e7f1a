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
OUT=${OUT:-$BUILD}
KNOWN=${KNOWN_LIST:-dv/known_issues.list}
TIMEOUT=${TIMEOUT:-3600}
OPT=${OPT:--O1}
OPT_DESIGN=${OPT_DESIGN:-$OPT}
# Compile the Verilator runtime at -O2, because its assertion control
# functions are called on every assertion evaluation and -O2 inlines them
OPT_GLOBAL=${OPT_GLOBAL:--O2}
THREADS=${THREADS:-1}
COVERAGE=${COVERAGE:-}

root=$(pwd)
mkdir -p "$BUILD/obj" "$BUILD/logs" "$OUT/logs" "$OUT/run" "$OUT/pcap" "$OUT/results"
[[ -n "$COVERAGE" ]] && mkdir -p "$OUT/coverage"
build_abs=$(cd "$BUILD" && pwd)
out_abs=$(cd "$OUT" && pwd)

# Share one compiler cache between builds, sizes and mutant copies
export CCACHE_DIR=${CCACHE_DIR:-$build_abs/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR=1
objcache=""
command -v ccache > /dev/null && objcache=ccache

# Set cpu to the CPU seconds of the finished child processes, in this shell,
# because a command substitution would count its own children only
cpu_seconds() {
    local file=$out_abs/times.$BASHPID
    times > "$file"
    cpu=$(tail -n 1 "$file" | tr 'ms' '  ' | awk '{ printf "%.0f", $1 * 60 + $2 + $3 * 60 + $4 }')
    rm -f "$file"
}

# Stage the sources with a schemata copy of rtl/ that holds every mutant row,
# off unless +MUTANT=<id> is given, so the tests and the mutant rows share
# one build per configuration
src=$build_abs/src
mkdir -p "$src/rtl"
ln -sfn "$root/dv" "$src/dv"
stage=$(mktemp -d "$src/stage.XXXXXX")
if [[ -n "$COVERAGE" ]]; then
    # Build coverage from rtl/ itself, so every point names a line of rtl/
    # and no mutant row adds a branch
    cp -r rtl "$stage/rtl"
elif ! scripts/mutants_schemata.py "$stage/rtl" > "$build_abs/schemata.log" 2>&1; then
    echo "build: not every mutant row is placed in the copy, see $BUILD/schemata.log"
    [[ -d "$stage/rtl" ]] || { echo "build: no schemata copy of rtl/"; echo "0 passed, 1 failed"; exit 1; }
fi

# Replace only the files that changed, so Verilator can skip an unchanged build
for file in "$stage"/rtl/*; do
    cmp -s "$file" "$src/rtl/${file##*/}" || cp "$file" "$src/rtl/"
done
for file in "$src"/rtl/*; do
    [[ -e "$stage/rtl/${file##*/}" ]] || rm -f "$file"
done
rm -rf "$stage"

# Sizes of the top-level testbench: ports, domains, FIFO depth, instances in
# the line, and whether the build holds every test or the size tests only
declare -A SIZE=([default]="4 4 16 4 all" [small]="2 1 8 1 sizes" [large]="8 4 64 1 sizes"
                 [line8]="4 4 16 8 all")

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
            read -r ports domains depth nodes suite <<< "${SIZE[$size]}"
            top=tb_top
            files=dv/tb/files.f
            params=(+define+ATW_TB_PORTS=$ports +define+ATW_TB_DOMAINS=$domains
                    +define+ATW_TB_FIFO_DEPTH=$depth +define+ATW_TB_NODES=$nodes)
            [[ "$suite" == sizes ]] && params+=(+define+ATW_TB_SIZES)
            # The oscillator clocks come from computed delays, which are never
            # zero, and without this option Verilator evaluates the design in
            # its active region in case they were
            params+=(--no-sched-zero-delay)
            (( THREADS > 1 )) && params+=(--threads "$THREADS")
            ;;
        *)
            echo "unknown configuration $config"
            return 1
            ;;
    esac
    # Bind the cover modules into every build, a bind to a module that the
    # build lacks is left out
    [[ -n "$COVERAGE" ]] && params+=(--coverage-line --coverage-user dv/checkers/atw_cover.sv)
    mkdir -p "$dir"
    dir=$(cd "$dir" && pwd)
    # Keep one object per generated file, so ccache and make -j see small units
    cd "$src" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv -Idv/env \
        --top-module "$top" -f "$files" "${params[@]}" \
        -Mdir "$dir" -o sim -j "$jobs" --output-groups 0 \
        -MAKEFLAGS "-f $root/scripts/tb_opt.mk OBJCACHE=$objcache OPT_FAST=$OPT OPT_DESIGN=$OPT_DESIGN OPT_SLOW=-O0 OPT_GLOBAL=$OPT_GLOBAL"
}

# Build every configuration, in parallel. Give each top-level build every job
# and a unit build two, because the unit builds end within a minute and the
# top-level builds would otherwise keep their small share to the end
declare -A wanted build_of_pid build_ok
for config in "${configs[@]}"; do wanted[$config]=1; done
count=${#wanted[@]}
start=$SECONDS
build_cpu=0
for config in "${!wanted[@]}"; do
    log=$build_abs/logs/build_${config/:/_}.log
    echo "build: $config (log $log)"
    per_build=2
    [[ "$config" == top* ]] && per_build=$JOBS
    (
        build_config "$config" "$per_build"
        status=$?
        cpu_seconds
        echo "build: $cpu s of CPU"
        exit $status
    ) > "$log" 2>&1 &
    build_of_pid[$!]=$config
done

# Run one test in its own folder
run_one() {
    local name=$1 config=$2 plusargs=$3 log=$out_abs/logs/$1.log
    local dir=$OUT/run/$name result=$out_abs/results/$1 begin=$SECONDS
    rm -rf "$dir" "$OUT/pcap/$name" "$result"
    mkdir -p "$dir" "$OUT/pcap/$name"
    if [[ "${build_ok[$config]}" != 1 ]]; then
        echo "build failed for $config" > "$log"
        return 2
    fi
    local binary=$build_abs/obj/$(obj_name "$config")/sim
    if [[ -n "$COVERAGE" ]]; then
        rm -f "$out_abs/coverage/$name.dat"
        plusargs="$plusargs +verilator+coverage+file+$out_abs/coverage/$name.dat"
    fi
    # shellcheck disable=SC2086
    (cd "$dir" && timeout "$TIMEOUT" "$binary" +verilator+rand+reset+2 $plusargs +ROOT="$root" \
        +PCAP_DIR="$out_abs/pcap/$name" > "$log" 2>&1)
    local status=$?
    (( status == 124 )) && { echo "wall-clock timeout after $TIMEOUT s" >> "$log"; return 3; }
    (( status == 0 )) && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED\|%Error" "$log"
    status=$?

    # Keep the verdict for the mutant baseline, which takes a pass of the same binary
    cpu_seconds
    echo "$status $(( SECONDS - begin )) $cpu $config $plusargs" > "$result"
    return $status
}

is_known() {
    [[ -f "$KNOWN" ]] && grep -q "^${1%@*} " "$KNOWN"
}

# Run the tests, JOBS at a time
passed=0 failed=0 known=0
declare -A run_pid run_start
report() {
    local i=$1 status=$2 name=${names[$1]}
    local took=$(( SECONDS - run_start[$1] )) cpu="" result=$out_abs/results/$name
    [[ -f "$result" ]] && cpu=", $(cut -d ' ' -f 3 "$result") s CPU"
    if (( status == 0 )); then
        echo "PASS: $name (${took} s$cpu)"
        passed=$(( passed + 1 ))
    elif is_known "$name"; then
        echo "KNOWN: $name (${took} s$cpu, listed in $KNOWN)"
        known=$(( known + 1 ))
    else
        local why="see $OUT/logs/$name.log"
        (( status == 2 )) && why="build failed, $why"
        (( status == 3 )) && why="wall-clock timeout, $why"
        echo "FAIL: $name (${took} s$cpu, $why)"
        failed=$(( failed + 1 ))
    fi
}
# Wait for the next build or run to end and report it. Poll each child and
# take its status with a plain wait, because wait -n can return for no job and
# leave its -p name unset.
collect() {
    local pid status config cpu j found
    while true; do
        for pid in "${!build_of_pid[@]}"; do
            kill -0 "$pid" 2> /dev/null && continue
            wait "$pid"
            status=$?
            config=${build_of_pid[$pid]}
            unset "build_of_pid[$pid]"
            log=$build_abs/logs/build_${config/:/_}.log
            cpu=$(sed -n 's/^build: \([0-9]*\) s of CPU$/\1/p' "$log" | tail -n 1)
            build_cpu=$(( build_cpu + ${cpu:-0} ))
            if (( status == 0 )); then
                build_ok[$config]=1
                echo "build: $config done (${cpu:-?} s of CPU)"
            else
                build_ok[$config]=0
                echo "build: $config FAILED, see $log"
            fi
            if (( ${#build_of_pid[@]} == 0 )); then
                echo "build: $count configurations in $(( SECONDS - start )) s, $build_cpu s of CPU"
            fi
            return
        done
        found=""
        local left=()
        for j in "${running[@]}"; do
            if [[ -z "$found" ]] && ! kill -0 "${run_pid[$j]}" 2> /dev/null; then
                wait "${run_pid[$j]}"
                report "$j" $?
                found=1
            else
                left+=("$j")
            fi
        done
        running=("${left[@]}")
        [[ -n "$found" ]] && return
        sleep 1
    done
}

# Start each run in list order once its build is done, JOBS at a time, so the
# runs of the first builds overlap the builds still going
queue=("${!names[@]}")
running=()
while (( ${#queue[@]} > 0 || ${#running[@]} > 0 || ${#build_of_pid[@]} > 0 )); do
    waiting=()
    for i in "${queue[@]}"; do
        if (( ${#running[@]} < JOBS )) && [[ -n "${build_ok[${configs[$i]}]:-}" ]]; then
            echo "run: ${names[$i]} ${configs[$i]} ${args[$i]}"
            run_start[$i]=$SECONDS
            run_one "${names[$i]}" "${configs[$i]}" "${args[$i]}" &
            run_pid[$i]=$!
            running+=("$i")
        else
            waiting+=("$i")
        fi
    done
    queue=("${waiting[@]}")
    collect
done
cpu_seconds
echo "run: ${#names[@]} runs, $(( cpu - build_cpu )) s of CPU"

# Decode the captures of a whole suite
if [[ -z "$TEST" && -z "${SEEDS:-}" ]]; then
    echo "run: pcap_check on $OUT/pcap"
    if dv/scripts/pcap_check.sh "$OUT/pcap" > "$OUT/logs/pcap_check.log" 2>&1; then
        echo "PASS: pcap_check"
        passed=$(( passed + 1 ))
    else
        echo "FAIL: pcap_check (see $OUT/logs/pcap_check.log)"
        failed=$(( failed + 1 ))
    fi
fi

[[ -n "${SEEDS:-}" ]] && echo "regress: ${#names[@]} runs, $(( failed + known )) failures ($known of them in $KNOWN)"
echo "$passed passed, $failed failed, $known known"
(( failed == 0 ))
