#!/usr/bin/env bash
# Run every SymbiYosys task of dv/formal and compare with the known issues
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD=${BUILD:-build}
JOBS=${JOBS:-$(nproc)}
KNOWN=${KNOWN_LIST:-dv/known_issues.list}
SBY_FILES=${SBY_FILES:-$(ls dv/formal/*.sby)}

out=$(mkdir -p "$BUILD/formal" && cd "$BUILD/formal" && pwd)
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }

# List the tasks, one line per file and task
declare -a jobs=()
for sby in $SBY_FILES; do
    unit=$(basename "$sby" .sby)
    tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$sby" | awk '{print $1}')
    for task in $tasks; do
        jobs+=("$(dirname "$sby") $unit $task")
    done
done
echo "formal: ${#jobs[@]} tasks, $JOBS at a time, results in $out"

# Run them, each in its own folder with its own log
run_one() {
    local dir=$1 unit=$2 task=$3 out=$4
    (cd "$dir" && sby -f -d "$out/${unit}_$task" "$unit.sby" "$task" > "$out/${unit}_$task.log" 2>&1)
    local status
    status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/${unit}_$task.log" | tail -1)
    echo "formal: ${unit}_$task ${status:-ERROR}"
}
export -f run_one
printf '%s\n' "${jobs[@]}" | xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$1" "$2" '"$out" > "$out/status.txt"
sort "$out/status.txt"

# Pass only when every task passes or is a listed known issue
bad=0
while read -r _ name status; do
    if [[ "$status" == PASS ]]; then
        continue
    fi
    if grep -q "^formal_$name " "$KNOWN" 2>/dev/null; then
        echo "formal: $name $status is a known issue"
    else
        echo "formal: $name $status, see $out/$name.log"
        bad=1
    fi
done < "$out/status.txt"
total=$(wc -l < "$out/status.txt")
passed=$(grep -c " PASS$" "$out/status.txt")
echo "formal: $passed of $total tasks passed"
[[ $total -eq ${#jobs[@]} && $bad -eq 0 ]] || { echo "formal: FAILED"; exit 1; }
echo "formal: passed"
