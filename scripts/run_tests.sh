#!/usr/bin/env bash
# Build and run the registered tests
set -u

build=${BUILD:-build}
jobs=${JOBS:-2}
list=dv/tests.list
known=dv/known_issues.list
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv
        --x-assign unique --x-initial unique -O2 -j "$jobs" --build-jobs "$jobs"
        -CFLAGS -O1)

# Compile a testbench once per build folder
compile() {
    local top=$1 files=$2 dir=$3
    if [[ -x $dir/V$top ]] && ! find rtl dv -newer "$dir/V$top" -name '*.*v*' | grep -q .; then
        return 0
    fi
    echo "build: $top"
    mkdir -p "$dir"
    verilator "${vflags[@]}" --Mdir "$dir" --top-module "$top" -f "$files" \
        > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; return 1; }
}

# Resolve a test line into testbench, folder and plusargs
resolve() {
    local target=$1
    if [[ $target == unit:* ]]; then
        local unit=${target#unit:}
        echo "tb_$unit dv/unit/$unit/files.f $build/unit_$unit"
    else
        echo "tb_top dv/tb/files.f $build/top"
    fi
}

# Run one test and leave its verdict in the log folder
run_one() {
    local name=$1 target=$2; shift 2
    local args=("$@") top files dir seed=1 a
    read -r top files dir < <(resolve "$target")
    local log=$build/logs/$name.log
    for a in "${args[@]}"; do [[ $a == +SEED=* ]] && seed=${a#+SEED=}; done
    echo "run: $name ${args[*]}"
    if [[ ! -x $dir/V$top ]]; then
        echo "build failed" > "$log"
    else
        (cd "$dir" && timeout 3000 "./V$top" +verilator+rand+reset+2 \
            "+verilator+seed+$seed" "+PCAP_DIR=$PWD/../pcap/$name" "${args[@]}") \
            > "$log" 2>&1
    fi
    if grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
        echo pass > "$build/logs/$name.verdict"
    else
        echo fail > "$build/logs/$name.verdict"
    fi
}

mkdir -p "$build/logs"
rm -f "$build"/logs/*.verdict
names=()
lines=()

# Select the tests
while read -r name target rest; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    [[ -n ${TEST:-} && $name != "$TEST" ]] && continue
    names+=("$name")
    lines+=("$name $target $rest")
done < "$list"
if [[ -n ${TEST:-} && ${#names[@]} -eq 0 ]]; then
    names+=("$TEST")
    lines+=("$TEST top +TEST=$TEST")
fi

# Build every testbench the selection needs
declare -A built
for line in "${lines[@]}"; do
    read -r name target rest <<< "$line"
    read -r top files dir < <(resolve "$target")
    [[ -n ${built[$dir]:-} ]] && continue
    built[$dir]=1
    compile "$top" "$files" "$dir" || echo "build: $top failed"
done

# Run them, as many at a time as there are cores
running=0
for line in "${lines[@]}"; do
    read -r name target rest <<< "$line"
    args=()
    for a in $rest; do
        [[ -n ${SEED:-} && $a == +SEED=* ]] && continue
        [[ -n ${HOPS:-} && $a == +HOPS=* ]] && continue
        args+=("$a")
    done
    [[ -n ${SEED:-} ]] && args+=("+SEED=$SEED")
    [[ -n ${HOPS:-} ]] && args+=("+HOPS=$HOPS")
    run_one "$name" "$target" "${args[@]}" &
    running=$((running + 1))
    if (( running >= jobs )); then
        wait -n
        running=$((running - 1))
    fi
done
wait

# Report
passed=0
failed=0
known_failed=0
failures=()
for name in "${names[@]}"; do
    log=$build/logs/$name.log
    grep -E 'max\|TE\||^hop ' "$log" | head -8
    if [[ $(cat "$build/logs/$name.verdict" 2>/dev/null) == pass ]]; then
        echo "PASS: $name"
        passed=$((passed + 1))
    elif [[ -f $known ]] && grep -q "^$name " "$known"; then
        echo "KNOWN: $name ($(grep "^$name " "$known" | cut -d' ' -f2-))"
        known_failed=$((known_failed + 1))
    else
        echo "FAIL: $name (log $log)"
        grep -m5 'TEST FAILED\|%Error\|Assertion\|ERROR' "$log"
        failed=$((failed + 1))
        failures+=("$name")
    fi
done

# Decode every egress capture when the whole suite ran
if [[ -z ${TEST:-} ]]; then
    if dv/scripts/pcap_check.sh "$build/pcap"; then
        echo "PASS: pcap_decode"
        passed=$((passed + 1))
    else
        echo "FAIL: pcap_decode"
        failed=$((failed + 1))
        failures+=(pcap_decode)
    fi
fi

(( ${#failures[@]} )) && echo "failed tests: ${failures[*]}"
echo "known issues: $known_failed failing as listed in $known"
echo "$passed passed, $failed failed"
(( failed == 0 ))
