#!/usr/bin/env bash
# ============================================================================
# synth_report.sh
# Time a synthesized unit at both corners
# ============================================================================
set -euo pipefail

unit=$1
name=$2
root=$3
work=$4
orfs=$5

results=$work/results/asap7/$name/base
logs=$work/logs/asap7/$name/base
summary=$(dirname "$work")/$name.synth.txt

# ----------------------------------------------------------------------------
# Library lists from the flow
# ----------------------------------------------------------------------------

library_list() {
  eval "$orfs -s print-$1" | sed -n "s/^$1: //p"
}

wc_libs=$(library_list WC_LIB_FILES)
bc_libs=$(library_list BC_LIB_FILES)
if [[ -z $wc_libs || -z $bc_libs ]]; then
  echo "synth_report: corner library lists are empty" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

for corner in WC BC; do
  libs=$wc_libs
  [[ $corner == BC ]] && libs=$bc_libs
  DESIGN_NAME=$unit SYN_CORNER=$corner SYN_LIB_FILES=$libs \
    SYN_NETLIST=$results/1_2_yosys.v SDC_FILE=$root/syn/constraint.sdc \
    sta -no_splash -exit "$root/syn/sta_synth.tcl" > "$logs/sta_$corner.log" 2>&1 ||
    { tail -20 "$logs/sta_$corner.log"; exit 1; }
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

# Every figure must be present, as a missing line means a step did not run
fail=0
require() {
  local corner=$1 key=$2 line
  line=$(grep -E "^$corner $key +-?[0-9]" "$logs/sta_$corner.log" | head -1) || true
  if [[ -z $line ]]; then
    echo "synth_report: $unit $corner $key missing" >&2
    fail=1
  fi
}

for corner in WC BC; do
  for key in cells registers latches macros setup hold; do
    require $corner $key
  done
done

latches=$(awk '$1 == "WC" && $2 == "latches" { print $3 }' "$logs/sta_WC.log")
if [[ ${latches:-0} -gt 0 ]]; then
  echo "synth_report: $unit has $latches latches" >&2
  fail=1
  awk '$1 == "WC" && $2 == "latch" { print $3 }' "$logs/sta_WC.log" | head -20 |
    while read -r latch; do
      source_line=$(grep -B4 -F "$latch" "$results/1_2_yosys.v" | grep -o 'src = "[^"]*"' | tail -1)
      echo "  latch $latch  ${source_line:-source unknown}" >&2
    done
fi

problems=$(sed -n 's/^Found and reported \([0-9]*\) problems.*/\1/p' \
  "$work/reports/asap7/$name/base/synth_check.txt" | tail -1)
if [[ -z $problems ]]; then
  echo "synth_report: $unit netlist check missing" >&2
  fail=1
fi

runtime=$(bash "$root/syn/flow_time.sh" "$logs"/1_1_yosys_canonicalize.log "$logs"/1_2_yosys.log) ||
  runtime=missing

count() {
  awk -v key="$1" '$1 == "WC" && $2 == key { print $3 }' "$logs/sta_WC.log"
}

{
  echo "$name  (ASAP7, 2500 ps, slack to data pins)"
  printf "  cells %s  registers %s  latches %s  macros %s  area %s um2  check problems %s\n" \
    "$(count cells)" "$(count registers)" "$(count latches)" "$(count macros)" \
    "$(count area)" "${problems:-missing}"
  grep -hE "^(WC|BC) (setup|hold|recovery|removal|latch) " \
    "$logs/sta_WC.log" "$logs/sta_BC.log" | sed 's/^/  /'
  echo "  yosys $runtime"
} | tee "$summary"

exit $fail
