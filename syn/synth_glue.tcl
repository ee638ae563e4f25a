# ============================================================================
# synth_glue.tcl
# Reduce ncv_top to its own glue around unit boxes
# ============================================================================

# Sourced by the canonicalize step of the flow when NCV_GLUE_UNITS is set.
# Every instance of a listed unit becomes a black box named after the unit, so
# that the separately synthesized unit netlist can be linked in its place.

set top $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Unit boxes
# ----------------------------------------------------------------------------

set instance_module [dict create]
foreach instance [tee -q -s result.string select -list $top/c:*] {
  set module [string trim [tee -q -s result.string select -list-mod $instance %M]]
  if {$module ne ""} {
    dict set instance_module $instance $module
  }
}

foreach unit $::env(NCV_GLUE_UNITS) {
  set matches   {}
  set instances {}
  dict for {instance module} $instance_module {
    if {[lindex [split $module \$] 0] eq $unit} {
      lappend matches $module
      lappend instances $instance
    }
  }
  set matches [lsort -unique $matches]

  # One elaborated copy per unit, so one netlist serves every instance
  if {[llength $matches] != 1} {
    error "synth_glue: $unit has [llength $matches] elaborated copies in $top"
  }
  set module [lindex $matches 0]
  blackbox =$module
  if {$module ne $unit} {
    yosys rename $module $unit
    foreach instance $instances {
      chtype -set $unit $instance
    }
  }
  puts "synth_glue: $unit is a black box for [join $instances { }]"
}

hierarchy -check -top $top

# ----------------------------------------------------------------------------
# Port list for the netlist assembly
# ----------------------------------------------------------------------------

write_verilog -blackboxes -noattr $::env(RESULTS_DIR)/glue_units.v
