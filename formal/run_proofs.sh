#!/bin/bash
# ============================================================================
# run_proofs.sh
# Run every SymbiYosys proof and summarize the results
# ============================================================================

set -u

work_root=${1:?usage: run_proofs.sh BUILD_DIR}
time_limit=${FORMAL_TIMEOUT:-600}
formal_dir=$(cd "$(dirname "$0")" && pwd)

if ! command -v sby > /dev/null; then
  echo "formal: sby not found on PATH"
  exit 1
fi

mkdir -p "$work_root"
cd "$formal_dir"

shopt -s nullglob
proofs=(*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no .sby files found"
  exit 1
fi

# Option value from the [options] section, or the default
sby_option() {
  awk -v key="$2" -v dflt="$3" '
    /^\[options\]/ { section = 1; next }
    /^\[/          { section = 0 }
    section && $1 == key { value = $2 }
    END { print (value == "" ? dflt : value) }' "$1"
}

passed=0
failed=0

for proof in "${proofs[@]}"; do
  name=${proof%.sby}
  mode=$(sby_option "$proof" mode bmc)
  depth=$(sby_option "$proof" depth 20)
  work="$work_root/$name"
  rm -rf "$work"

  start=$SECONDS
  timeout "$time_limit" sby -f "$proof" -d "$work" > "$work_root/$name.log" 2>&1
  rc=$?
  elapsed=$((SECONDS - start))

  # Only PASS counts. UNKNOWN, ERROR, a time-out or a missing status fails.
  status=ERROR
  if [ $rc -eq 124 ]; then
    status=TIMEOUT
  elif [ -f "$work/status" ]; then
    status=$(awk 'NR == 1 { print $1 }' "$work/status")
  fi

  case $mode in
    prove) scope="unbounded" ;;
    bmc)   scope="bounded, $depth cycles" ;;
    cover) scope="covers within $depth cycles" ;;
    *)     scope="mode $mode" ;;
  esac

  printf "%-20s %-8s %-28s %5d s\n" "$name" "$status" "$scope" "$elapsed"

  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
