# ============================================================================
# pnr_check.tcl
# Routing and timing sign-off figures of a finished unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set results $::env(RESULTS_DIR)
set failed  0

proc fail {message} {
  global failed
  puts "pnr_check: $message"
  set failed 1
}

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------

set spef $results/6_final.spef
if {![file exists $spef]} {
  puts "pnr_check: $spef is missing"
  exit 1
}
set_propagated_clock [all_clocks]
read_spef $spef

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

set block     [ord::get_db_block]
set signals   0
set unrouted  0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signals
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "pnr_check: unrouted net [$net getName]"
    }
  }
}

set cells     0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}

# The router writes its violations to this report, one block per marker
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count  0
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $handle
} else {
  fail "$drc_report is missing"
}

# The router log gives the same count at the end of its last iteration
set route_log $::env(LOG_DIR)/5_2_route.log
set log_count ""
if {[file exists $route_log]} {
  set handle [open $route_log r]
  foreach line [split [read $handle] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> log_count
  }
  close $handle
}
if {$log_count eq ""} {
  fail "no violation count in $route_log"
} elseif {$log_count != $drc_count} {
  fail "router log gives $log_count violations, the report $drc_count"
}

puts [format "%-9s %10d" cells $cells]
puts [format "%-9s %10d" nets $signals]
puts [format "%-9s %10d" unrouted $unrouted]
puts [format "%-9s %10d" drc $drc_count]

if {$signals == 0} {
  fail "no signal nets"
}
if {$unrouted > 0} {
  fail "$unrouted nets are not routed"
}
if {$drc_count > 0} {
  fail "$drc_count router DRC violations"
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
                 -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      fail "no $check path at $corner"
      continue
    }
    set path  [lindex $paths 0]
    set slack [get_property $path slack]
    puts [format "%-2s %-6s %10.1f ps  from %s  to %s" $corner $check $slack \
            [get_full_name [get_property $path startpoint]] \
            [get_full_name [get_property $path endpoint]]]
    if {$slack < 0} {
      fail "negative $check slack at $corner"
    }
  }
}

# ----------------------------------------------------------------------------
# Area
# ----------------------------------------------------------------------------

set micron    [expr {double([$block getDbUnitsPerMicron])}]
set die       [$block getDieArea]
set core      [$block getCoreArea]
set core_area [expr {[$core dx] / $micron * [$core dy] / $micron}]
set cell_area 0.0
set macros    0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + [$master getWidth] / $micron * [$master getHeight] / $micron}]
}

puts [format "%-9s %10.1f x %.1f um" die [expr {[$die dx] / $micron}] [expr {[$die dy] / $micron}]]
puts [format "%-9s %10.1f x %.1f um" core [expr {[$core dx] / $micron}] [expr {[$core dy] / $micron}]]
puts [format "%-9s %10.1f %%  of %.1f um2 core" util [expr {100.0 * $cell_area / $core_area}] $core_area]
puts [format "%-9s %10d" macros $macros]

# ----------------------------------------------------------------------------
# Power
# ----------------------------------------------------------------------------

# The flow's default switching activity, so the figure compares units only
foreach corner $::env(CORNERS) {
  sta::with_output_to_variable report [list report_power -corner $corner]
  set total ""
  foreach line [split $report "\n"] {
    regexp {^Total\s+\S+\s+\S+\s+\S+\s+(\S+)} $line -> total
  }
  if {$total eq ""} {
    fail "no total power at $corner"
  } else {
    puts [format "%-2s power %10.3f mW" $corner [expr {$total * 1000.0}]]
  }
}

if {$failed} {
  puts "pnr_check: FAIL"
  exit 1
}
puts "pnr_check: PASS"
