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

# A linked unit netlist is a hierarchical instance, so counts are taken over
# the leaf cells below every level
set cells     [get_cells -hierarchical -filter "is_hierarchical==0" *]
set units     [get_cells -filter "is_hierarchical==1" *]
set registers [all_registers -cells -edge_triggered]
set latches   [all_registers -cells -level_sensitive]
set macros    [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]

if {[llength $cells] == 0} {
  puts stderr "sta_synth: $design has no cells"
  exit 1
}

# Leaf cells of the top level itself are owned by "top", ports by "port"
proc owner {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    if {[llength [get_ports -quiet $name]] > 0} {
      return port
    }
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# Area from one liberty lookup per cell type
set type_count [dict create]
set type_cell  [dict create]
set unit_count [dict create]
set unit_area  [dict create]
foreach cell $cells {
  set type [get_property $cell ref_name]
  dict incr type_count $type
  if {![dict exists $type_cell $type]} {
    dict set type_cell $type $cell
  }
}

set type_area [dict create]
set area      0.0
dict for {type count} $type_count {
  set library_cell [get_property [dict get $type_cell $type] liberty_cell]
  if {$library_cell eq "NULL" || $library_cell eq ""} {
    puts stderr "sta_synth: $type has no liberty cell"
    exit 1
  }
  dict set type_area $type [get_property $library_cell area]
  set area [expr {$area + $count * [dict get $type_area $type]}]
}

if {[llength $units] > 0} {
  foreach cell $cells {
    set unit [owner [get_full_name $cell]]
    if {![dict exists $unit_count $unit]} {
      dict set unit_area $unit 0.0
    }
    dict incr unit_count $unit
    dict set unit_area $unit [expr {[dict get $unit_area $unit] + \
                                    [dict get $type_area [get_property $cell ref_name]]}]
  }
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
puts [format "%-2s %-9s %10.1f um2" $corner area $area]

if {[llength $reset_ends] > 0} {
  worst $corner recovery max $reset_ends
  worst $corner removal  min $reset_ends
}

# The synchronized resets of the top level are not buffered before placement
# either, and the port gating in reset takes them as data. Paths launched by
# the reset synchronizers are reported on their own line and then left out.
set reset_sync [get_cells -quiet -hierarchical -filter "is_hierarchical==0" *rst_sync*]
if {[llength $reset_sync] > 0} {
  set paths [find_timing_paths -path_delay max -from $reset_sync -to $data_ends \
               -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    puts [format "%-2s %-9s %10.1f ps  from %s  to %s" $corner reset \
            [get_property $path slack] [get_full_name [get_property $path startpoint]] \
            [get_full_name [get_property $path endpoint]]]
  }
  set_false_path -from $reset_sync
}

worst $corner setup max $data_ends
worst $corner hold  min $data_ends

foreach latch $latches {
  puts "$corner latch     [get_full_name $latch]"
}

# ----------------------------------------------------------------------------
# Units and the paths between them
# ----------------------------------------------------------------------------

# For every unit the worst endpoints reached through its outputs are searched,
# and the worst path into each other owner is kept. An endpoint whose worst
# path through the unit runs to the unit itself, through the top level, is
# listed under the unit.
set cross_paths 2000

foreach unit [lsort [dict keys $unit_count]] {
  puts [format "%-2s unit      %-14s %8d cells %12.1f um2" $corner $unit \
          [dict get $unit_count $unit] [dict get $unit_area $unit]]
}

foreach instance $units {
  set unit    [get_full_name $instance]
  set outputs [get_pins -of_objects $instance -filter "direction==output"]
  if {[llength $outputs] == 0} {
    continue
  }
  set paths [find_timing_paths -path_delay max -through $outputs -to $data_ends \
               -group_path_count $cross_paths -endpoint_path_count 1 -sort_by_slack]
  set worst [dict create]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set to  [owner $end]
    if {![dict exists $worst $to]} {
      dict set worst $to [list [get_property $path slack] \
                            [get_full_name [get_property $path startpoint]] $end]
    }
  }
  dict for {to found} $worst {
    lassign $found slack start end
    puts [format "%-2s cross     %10.1f ps  %s -> %s  from %s  to %s" $corner $slack \
            $unit $to $start $end]
  }
}

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------

report_checks -path_delay max -to $data_ends -format full -digits 1
report_checks -path_delay min -to $data_ends -format full -digits 1
