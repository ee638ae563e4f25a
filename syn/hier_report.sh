#!/usr/bin/env bash
# ============================================================================
# hier_report.sh
# Link unit netlists under the glue and time them
# ============================================================================
set -euo pipefail

# Hashes of the files a unit is built from, as slang resolves them
sources() {
  local depfile
  depfile=$(mktemp)
  (cd "$2" && slang -q --ignore-unknown-modules -D SYNTHESIS --top "$1" -f rtl/ncv.f \
    --depfile-trim --Mmodule "$depfile" 2> /dev/null && xargs sha1sum < "$depfile")
  rm -f "$depfile"
}

if [[ ${1:-} == --sources ]]; then
  sources "$2" "$3"
  exit
fi

units=$1
root=$2
work=$3
orfs=$4

top=ncv_top
glue=${top}_glue
build=$(dirname "$work")
results=$work/results/asap7
logs=$build/hier
netlist=$build/${top}_hier.v
summary=$build/${top}_hier.synth.txt
mkdir -p "$logs"

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# A unit netlist counts only if every file it was synthesized from is
# unchanged, so units can be synthesized at different times
fail=0
netlists=()
for unit in $units; do
  file=$results/$unit/base/1_2_yosys.v
  if [[ ! -s $file ]]; then
    echo "hier_report: $unit has no netlist, run make synth UNIT=$unit" >&2
    fail=1
  elif ! sources "$unit" "$root" | cmp -s - "$build/$unit.sources"; then
    echo "hier_report: $unit netlist was synthesized from other RTL" >&2
    sources "$unit" "$root" | diff - "$build/$unit.sources" >&2 || true
    fail=1
  fi
  netlists+=("$file")
done
for file in "$results/$glue/base/1_2_yosys.v" "$results/$glue/base/glue_units.v"; do
  [[ -s $file ]] || { echo "hier_report: $file is missing" >&2; fail=1; }
done
[[ $fail == 0 ]] || exit 1

python3 "$root/syn/hier_ports.py" "$units" "$results/$glue/base/glue_units.v" \
  "${netlists[@]}" | tee "$logs/ports.log"

cat "$results/$glue/base/1_2_yosys.v" "${netlists[@]}" > "$netlist"

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

library_list() {
  eval "$orfs -s print-$1" | sed -n "s/^$1: //p"
}

wc_libs=$(library_list WC_LIB_FILES)
bc_libs=$(library_list BC_LIB_FILES)
if [[ -z $wc_libs || -z $bc_libs ]]; then
  echo "hier_report: corner library lists are empty" >&2
  exit 1
fi

for corner in WC BC; do
  libs=$wc_libs
  [[ $corner == BC ]] && libs=$bc_libs
  start=$(date +%s)
  DESIGN_NAME=$top SYN_CORNER=$corner SYN_LIB_FILES=$libs \
    SYN_NETLIST=$netlist SDC_FILE=$root/syn/constraint.sdc \
    /usr/bin/time -f "sta peak %M KB" \
    sta -no_splash -exit "$root/syn/sta_synth.tcl" > "$logs/sta_$corner.log" 2>&1 ||
    { tail -20 "$logs/sta_$corner.log"; exit 1; }
  echo "sta time $(($(date +%s) - start)) s" >> "$logs/sta_$corner.log"
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# Every figure must be present, as a missing line means a step did not run
require() {
  local corner=$1 key=$2 line
  line=$(grep -E "^$corner $key +-?[0-9]" "$logs/sta_$corner.log" | head -1) || true
  if [[ -z $line ]]; then
    echo "hier_report: $corner $key missing" >&2
    fail=1
  fi
}

for corner in WC BC; do
  for key in cells registers latches macros area setup hold reset cross; do
    require $corner $key
  done
done

# Unresolved cells would leave part of the design untimed
if grep -q "Creating black box" "$logs/sta_WC.log"; then
  echo "hier_report: the netlist did not link in full" >&2
  grep "Creating black box" "$logs/sta_WC.log" | head -5 >&2
  fail=1
fi

latches=$(awk '$1 == "WC" && $2 == "latches" { print $3 }' "$logs/sta_WC.log")
if [[ ${latches:-0} -gt 0 ]]; then
  echo "hier_report: $top has $latches latches" >&2
  fail=1
fi

problems=0
for name in $glue $units; do
  count=$(sed -n 's/^Found and reported \([0-9]*\) problems.*/\1/p' \
    "$work/reports/asap7/$name/base/synth_check.txt" 2>/dev/null | tail -1) || true
  if [[ -z $count ]]; then
    echo "hier_report: $name netlist check missing" >&2
    fail=1
  else
    problems=$((problems + count))
  fi
done

# Run time is the sum of the Yosys steps, glue included, and the timing runs
yosys_logs=()
for name in $glue $units; do
  yosys_logs+=("$work/logs/asap7/$name/base/1_1_yosys_canonicalize.log"
    "$work/logs/asap7/$name/base/1_2_yosys.log")
done
runtime=$(bash "$root/syn/flow_time.sh" "${yosys_logs[@]}") || runtime=missing
sta_time=$(awk '/^sta time/ { sum += $3 } END { print sum }' "$logs"/sta_WC.log "$logs"/sta_BC.log)
sta_peak=$(awk '/^sta peak/ { if ($3 > peak) peak = $3 } END { printf "%d", peak / 1024 }' \
  "$logs"/sta_WC.log "$logs"/sta_BC.log)

count() {
  awk -v key="$1" '$1 == "WC" && $2 == key { print $3 }' "$logs/sta_WC.log"
}

{
  echo "$top, units linked  (ASAP7, 2500 ps, slack to data pins)"
  printf "  cells %s  registers %s  latches %s  macros %s  area %s um2  check problems %s\n" \
    "$(count cells)" "$(count registers)" "$(count latches)" "$(count macros)" \
    "$(count area)" "$problems"
  grep -hE "^WC unit " "$logs/sta_WC.log" | sed 's/^WC /  /'
  grep -hE "^(WC|BC) (setup|hold|recovery|removal|reset|latch) " \
    "$logs/sta_WC.log" "$logs/sta_BC.log" | sed 's/^/  /'
  grep -hE "^(WC|BC) cross " "$logs/sta_WC.log" "$logs/sta_BC.log" |
    sort -k1,1 -k3,3g | sed 's/^/  /'
  echo "  yosys $runtime"
  echo "  sta ${sta_time} s  peak ${sta_peak} MB"
} | tee "$summary"

exit $fail
