#!/usr/bin/env bash
# ============================================================================
# gate_run.sh
# Runs of a unit test on a netlist, one per seed
# ============================================================================
set -uo pipefail

binary=$1
logs=$2
pass=$3
seeds=$4
runs=$5

# Runs are separated by ';', and '-' stands for a run without arguments
fail=0
for seed in $seeds; do
  index=0
  IFS=';' read -ra run_list <<< "$runs"
  for run in "${run_list[@]}"; do
    [[ $run == - ]] && run=
    log=$logs/seed_${seed}_run_${index}.log
    start=$(date +%s)
    # shellcheck disable=SC2086
    "$binary" $run +verilator+rand+reset+2 +verilator+seed+$seed > "$log" 2>&1
    status=$?
    verdict=FAIL
    if [[ $status == 0 ]] && grep -qE "$pass" "$log"; then
      verdict=PASS
    else
      fail=1
    fi
    printf "gate: seed %s run '%s' %s in %d s: %s\n" "$seed" "$run" "$verdict" \
      $(($(date +%s) - start)) "$(grep -E "$pass|FAIL|checks|errors" "$log" | tail -2 | tr '\n' ' ')"
    index=$((index + 1))
  done
done
exit $fail
