#!/usr/bin/env bash
# ============================================================================
# run.sh
# Check every Murphi model with rumur
# ============================================================================
set -euo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${BUILD_DIR:-$model_dir/../build/model}
threads=${THREADS:-2}
time_limit=${TIME_LIMIT:-300}

for tool in rumur cc timeout; do
  command -v "$tool" >/dev/null || { echo "FAIL: $tool not found" >&2; exit 1; }
done
mkdir -p "$build_dir"

# Model and constant overrides per run. axi_ids.m checks its read and write
# halves separately because their product does not finish.
runs=(
  "axi_ids.m PART=1"
  "axi_ids.m PART=2"
  "store_order.m"
)

status=0
for run in "${runs[@]}"; do
  read -r model overrides <<<"$run"
  name=${model%.m}${overrides:+_${overrides//[^A-Za-z0-9]/_}}
  source=$build_dir/$name.m
  cp "$model_dir/$model" "$source"
  for override in $overrides; do
    key=${override%%=*}
    value=${override#*=}
    grep -q "^  $key *:" "$source" || { echo "FAIL: $model has no constant $key" >&2; exit 1; }
    sed -i "s/^  $key\( *\): .*;/  $key\1: $value;/" "$source"
  done

  rumur --threads "$threads" --deadlock-detection stuck --output "$build_dir/$name.c" "$source"
  cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread

  start=$(date +%s)
  if timeout "$time_limit" "$build_dir/$name" >"$build_dir/$name.log" 2>&1 \
     && grep -q "No error found" "$build_dir/$name.log"; then
    states=$(grep -Eo "[0-9]+ states" "$build_dir/$name.log" | tail -n 1)
    echo "PASS $name: $states in $(( $(date +%s) - start )) s"
  else
    echo "FAIL $name: see $build_dir/$name.log"
    status=1
  fi
done
exit $status
