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

passed=0
failed=0
known_failed=0
failures=()

# Compile a testbench once per build folder
compile() {
    local top=$1 files=$2 dir=$3
    if [[ -x $dir/V$top && $dir/V$top -nt $files ]] && \
       ! find rtl dv -newer "$dir/V$top" -name '*.*v*' | grep -q .; then
        return 0
    fi
    echo "build: $top"
    mkdir -p "$dir"
    verilator "${vflags[@]}" --Mdir "$dir" --top-module "$top" -f "$files" \
        > "$dir/build.log" 2>&1 || { tail -30 "$dir/build.log"; return 1; }
}

# Run one test line: name target plusargs
run_one() {
    local name=$1 target=$2; shift 2
    local args=("$@") top files dir
    if [[ $target == unit:* ]]; then
        local unit=${target#unit:}
        top=tb_$unit; files=dv/unit/$unit/files.f; dir=$build/unit_$unit
    else
        top=tb_top; files=dv/tb/files.f; dir=$build/top
    fi
    [[ -n ${SEED:-} ]] && args=("${args[@]/+SEED=*/}" "+SEED=$SEED")
    [[ -n ${HOPS:-} ]] && args=("${args[@]/+HOPS=*/}" "+HOPS=$HOPS")
    local log=$build/logs/$name.log
    mkdir -p "$build/logs"
    local ok=0
    if compile "$top" "$files" "$dir"; then
        echo "run: $name ${args[*]}"
        local seed=1
        for a in "${args[@]}"; do [[ $a == +SEED=* ]] && seed=${a#+SEED=}; done
        (cd "$dir" && timeout 1800 "./V$top" +verilator+rand+reset+2 \
            "+verilator+seed+$seed" +PCAP_DIR="$PWD/../pcap/$name" "${args[@]}") \
            > "$log" 2>&1
        grep -E 'max\|TE\||^hop' "$log" || true
        if grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
            ok=1
        fi
    else
        echo "build failed" > "$log"
    fi
    if (( ok )); then
        echo "PASS: $name"
        passed=$((passed + 1))
    elif [[ -f $known ]] && grep -qw "^$name" "$known"; then
        echo "KNOWN: $name (listed in $known)"
        grep -m3 'TEST FAILED\|Error\|%Error' "$log"
        known_failed=$((known_failed + 1))
    else
        echo "FAIL: $name (log $log)"
        grep -m5 'TEST FAILED\|Error\|%Error\|Assertion' "$log"
        failed=$((failed + 1))
        failures+=("$name")
    fi
}

selected=0
while read -r name target rest; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    if [[ -n ${TEST:-} && $name != "$TEST" ]]; then
        continue
    fi
    # shellcheck disable=SC2086
    run_one "$name" "$target" $rest
    selected=$((selected + 1))
done < "$list"

# A top-level test that is not registered under its own name
if [[ -n ${TEST:-} && $selected -eq 0 ]]; then
    run_one "$TEST" top "+TEST=$TEST"
    selected=1
fi

if (( selected == 0 )); then
    echo "no test selected"
    failed=$((failed + 1))
fi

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
echo "known issues: $known_failed failing as listed"
echo "$passed passed, $failed failed"
(( failed == 0 ))
