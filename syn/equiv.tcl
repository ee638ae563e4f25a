# ============================================================================
# equiv.tcl
# One side of the netlist equivalence check as RTLIL
# ============================================================================

set unit $::env(NCV_EQUIV_UNIT)
set side $::env(NCV_EQUIV_SIDE)
set root $::env(NCV_ROOT)
set out  $::env(NCV_EQUIV_OUT)

# ----------------------------------------------------------------------------
# RTL side
# ----------------------------------------------------------------------------

# The flow's coarse synthesis is repeated with the hierarchy it keeps, but the
# front end runs without instance caching, so every lane is elaborated apart.
# The flip-flops are named after the wires they drive, as in the flow, and
# the other names of each register are kept for the pairing of flip-flops.
proc read_rtl {unit root} {
  set files {}
  foreach line [split [read [open $root/rtl/ncv.f]] "\n"] {
    if {[regexp {\.s?v$} $line]} {
      lappend files $root/$line
    }
  }
  yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    --top $unit {*}$files
  yosys setattr -unset init
  yosys hierarchy -check -top $unit
  yosys synth -flatten -top $unit -noabc \
    -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
  yosys chformal -remove
  yosys delete t:\$print
  yosys rename -wire
  yosys opt
}

# ----------------------------------------------------------------------------
# Netlist side
# ----------------------------------------------------------------------------

# Cell functions come from the liberty files of the synthesis corner. A
# flip-flop cell becomes a module holding one Yosys flip-flop, whose name
# after flattening starts with the name of the cell instance.
proc read_gate {unit netlist} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
    yosys read_liberty -ignore_miss_func $lib
  }
  yosys read_verilog $netlist
  yosys hierarchy -check -top $unit
}

# ----------------------------------------------------------------------------
# Flatten and normalize
# ----------------------------------------------------------------------------

if {$side eq "rtl"} {
  read_rtl $unit $root
} else {
  read_gate $unit $::env(NCV_EQUIV_NETLIST)
}

yosys setattr -mod -unset keep_hierarchy
yosys flatten -noscopeinfo
yosys setundef -zero -undriven

# The liberty import builds the set and reset of a flip-flop from gates, so
# constants reach the flip-flop only after the gates are folded
yosys aigmap
yosys opt_expr
yosys opt_dff -nodffe -nosdff
yosys opt_clean
yosys dfflegalize -cell {$_DFF_P_} x -cell {$_DFF_PN0_} x -cell {$_DFF_PN1_} x

# The steps below move the output of a flip-flop with reset or inversion
# behind new gates, so the names of each register are taken from here
yosys write_rtlil $out.names.il

# Every flip-flop starts at its reset value, or zero without reset, and is
# then stored inverted where that value is one. A cell that stores the
# inverted output (DFFASRHQNx1) thus holds the same state as its register.
yosys setundef -init -zero t:\$_DFF_P_ t:\$_DFF_PN0_
yosys setundef -init -one t:\$_DFF_PN1_
yosys zinit
yosys async2sync
yosys dffunmap
yosys opt_clean
yosys tee -q -o $out.stat stat
yosys write_rtlil $out.il
