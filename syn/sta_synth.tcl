# ============================================================================
# sta_synth.tcl
# Timing of a synthesized netlist at one corner
# ============================================================================

# ----------------------------------------------------------------------------
# Load
# ----------------------------------------------------------------------------

set design  $::env(DESIGN_NAME)
set corner  $::env(SYN_CORNER)
set netlist $::env(SYN_NETLIST)

foreach lib $::env(SYN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $netlist
link_design $design
read_sdc $::env(SDC_FILE)

# ----------------------------------------------------------------------------
# Cell counts
# ----------------------------------------------------------------------------

set cells     [get_cells *]
set registers [all_registers -cells -edge_triggered]
set latches   [all_registers -cells -level_sensitive]
set macros    [get_cells -quiet -filter "ref_name =~ fake*" *]

if {[llength $cells] == 0} {
  puts stderr "sta_synth: $design has no cells"
  exit 1
}

# ----------------------------------------------------------------------------
# Endpoints
# ----------------------------------------------------------------------------

# Reset nets are not buffered before placement, so recovery and removal are
# reported on their own line and left out of the worst slack. The data pin
# list of OpenSTA also holds the asynchronous pins, which are taken out here.
set reset_ends [all_registers -async_pins]
set reset_names [dict create]
foreach pin $reset_ends {
  dict set reset_names [get_full_name $pin] 1
}

set data_ends [all_outputs]
foreach pin [all_registers -data_pins] {
  if {![dict exists $reset_names [get_full_name $pin]]} {
    lappend data_ends $pin
  }
}

proc worst {corner check delay ends} {
  set paths [find_timing_paths -path_delay $delay -to $ends \
               -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts [format "%-2s %-9s %10s" $corner $check none]
    return
  }
  set path  [lindex $paths 0]
  set slack [get_property $path slack]
  puts [format "%-2s %-9s %10.1f ps  from %s  to %s" $corner $check $slack \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

puts [format "%-2s %-9s %10d" $corner cells     [llength $cells]]
puts [format "%-2s %-9s %10d" $corner registers [llength $registers]]
puts [format "%-2s %-9s %10d" $corner latches   [llength $latches]]
puts [format "%-2s %-9s %10d" $corner macros    [llength $macros]]

worst $corner setup max $data_ends
worst $corner hold  min $data_ends
if {[llength $reset_ends] > 0} {
  worst $corner recovery max $reset_ends
  worst $corner removal  min $reset_ends
}

foreach latch $latches {
  puts "$corner latch     [get_full_name $latch]"
}

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------

report_checks -path_delay max -to $data_ends -format full -digits 1
report_checks -path_delay min -to $data_ends -format full -digits 1
