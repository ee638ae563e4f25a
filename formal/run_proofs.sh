#!/bin/bash
# ============================================================================
# run_proofs.sh
# Run every SymbiYosys proof and summarize the results
# ============================================================================

set -u

work_root=${1:?usage: run_proofs.sh BUILD_DIR}
time_limit=${FORMAL_TIMEOUT:-1800}
jobs_limit=${FORMAL_JOBS:-1}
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

# One proof or task, its summary line written to LABEL.result
run_one() {
  local proof=$1 task=$2 label=$3
  local name mode depth engine work start rc elapsed status scope task_args
  name=${proof%.sby}
  mode=$(sby_option "$proof" mode bmc)
  depth=$(sby_option "$proof" depth 20)
  engine=$(sby_engine "$proof")
  task_args=()
  if [ "$task" != "-" ]; then
    task_args=("$task")
  fi
  work="$work_root/${label//\//_}"
  rm -rf "$work"

  start=$SECONDS
  timeout "$time_limit" sby -f "$proof" "${task_args[@]}" -d "$work" \
    > "$work.log" 2>&1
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

  printf "%-26s %-8s %-30s %5d s\n" "$label" "$status" "$scope" "$elapsed" \
    > "$work.result"
}

# Every proof, and every task of a file with tasks
labels=()
total_start=$SECONDS

for proof in "${proofs[@]}"; do
  name=${proof%.sby}
  tasks=$(sby --dumptasks "$proof" 2> /dev/null)
  if [ -z "$tasks" ]; then
    tasks="-"
  fi

  for task in $tasks; do
    if [ "$task" = "-" ]; then
      label=$name
    else
      label=$name/$task
    fi
    labels+=("$label")
    rm -f "$work_root/${label//\//_}.result"

    # At most FORMAL_JOBS runs at once
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_limit" ]; do
      wait -n
    done
    run_one "$proof" "$task" "$label" &
  done
done
wait

# A run that left no summary line failed
passed=0
failed=0

for label in "${labels[@]}"; do
  result="$work_root/${label//\//_}.result"
  if [ -f "$result" ]; then
    cat "$result"
    status=$(awk '{ print $2 }' "$result")
  else
    printf "%-26s %-8s\n" "$label" ERROR
    status=ERROR
  fi
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed in $((SECONDS - total_start)) s"
[ $failed -eq 0 ]
