#!/usr/bin/env bash
# Model-check the timestamp pairing rules with Rumur
set -euo pipefail

out=${1:-build/model}
mkdir -p "$out"
status=0

for model in sync_pairing pdelay_pairing egress_pipeline; do
    echo "model: $model"
    rumur --output "$out/$model.c" "dv/model/$model.m"
    gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
    if ! timeout 300 "$out/$model" > "$out/$model.log" 2>&1; then
        echo "model: $model failed or ran past five minutes (log $out/$model.log)"
        status=1
    fi
    grep -E 'error|No error|states, ' "$out/$model.log" | sed 's/^[[:space:]]*/  /'
    grep -q 'No error found' "$out/$model.log" || status=1
done

exit $status
