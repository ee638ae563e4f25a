#!/bin/bash
# ============================================================================
# run_proofs.sh
# Run every SymbiYosys proof and summarize the results
# ============================================================================

set -u

work_root=${1:?usage: run_proofs.sh BUILD_DIR}
time_limit=${FORMAL_TIMEOUT:-1800}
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

# First engine line, options after "--" left out
sby_engine() {
  awk '
    /^\[engines\]/ { section = 1; next }
    /^\[/           { section = 0 }
    section && NF && !done { sub(/ --.*/, ""); print; done = 1 }' "$1"
}

passed=0
failed=0
total_start=$SECONDS

for proof in "${proofs[@]}"; do
  name=${proof%.sby}
  mode=$(sby_option "$proof" mode bmc)
  depth=$(sby_option "$proof" depth 20)
  engine=$(sby_engine "$proof")

  # A file with tasks runs once per task
  tasks=$(sby --dumptasks "$proof" 2> /dev/null)
  if [ -z "$tasks" ]; then
    tasks="-"
  fi

  for task in $tasks; do
    if [ "$task" = "-" ]; then
      label=$name
      task_args=()
    else
      label=$name/$task
      task_args=("$task")
    fi
    work="$work_root/${label//\//_}"
    rm -rf "$work"

    start=$SECONDS
    timeout "$time_limit" sby -f "$proof" "${task_args[@]}" -d "$work" \
      > "$work_root/${label//\//_}.log" 2>&1
    rc=$?
    elapsed=$((SECONDS - start))

    # Only PASS counts. UNKNOWN, ERROR, a time-out or a missing status fails.
    status=ERROR
    if [ $rc -eq 124 ]; then
      status=TIMEOUT
    elif [ -f "$work/status" ]; then
      status=$(awk 'NR == 1 { print $1 }' "$work/status")
    fi

    # smtbmc proves by k-induction, abc pdr by PDR
    case $mode in
      prove)
        case $engine in
          smtbmc*) scope="unbounded, induction k=$depth" ;;
          *)       scope="unbounded, ${engine#abc }" ;;
        esac ;;
      bmc)   scope="bounded, $depth cycles" ;;
      cover) scope="covers within $depth cycles" ;;
      *)     scope="mode $mode" ;;
    esac

    # A bounded check proves nothing past its depth, so it fails too
    if [ "$mode" = bmc ] && [ "$status" = PASS ]; then
      status=BOUNDED
    fi

    printf "%-26s %-8s %-30s %5d s\n" "$label" "$status" "$scope" "$elapsed"

    if [ "$status" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed in $((SECONDS - total_start)) s"
[ $failed -eq 0 ]
