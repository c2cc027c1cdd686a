# SIGNOFF FIGURES
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
set block [ord::get_db_block]

# CELLS AND AREA
# Fill, tap and decap cells are left out, as in the final netlist.
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
set micron [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
puts $summary "cells $cells"
puts $summary "area_um2 [format %.1f $area]"
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
puts $summary "utilization_pct [format %.1f [expr {100.0 * $area / $core_area}]]"

# TIMING BY CORNER
# Slacks come back in seconds and are written in picoseconds.
set failed 0
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {kind min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $summary "${kind}_wns_ps $corner [format %.1f $worst]"
    puts $summary "${kind}_tns_ps $corner [format %.1f $total]"
    if {$worst < 0} { set failed 1 }
  }
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.txt
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    -fields {fanout capacitance slew} >> $::env(REPORTS_DIR)/signoff_setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.txt
}

# SETUP BY KIND OF PATH
# A path from an input to an output of a unit carries two shares of the
# budget between units, so the paths that start or end at a register are
# also given alone.
foreach corner $::env(CORNERS) {
  set kinds [dict create \
    through [list [list -from [all_inputs] -to [all_outputs]]] \
    registers [list [list -to [all_registers -data_pins]] \
                    [list -from [all_registers -clock_pins] -to [all_outputs]]]]
  dict for {kind searches} $kinds {
    set worst {}
    foreach search $searches {
      foreach path [find_timing_paths {*}$search -path_delay max -corner $corner] {
        set slack [get_property $path slack]
        if {$worst eq {} || $slack < $worst} { set worst $slack }
      }
    }
    puts $summary "setup_${kind}_ps $corner [expr {$worst eq {} ? {none} : [format %.1f $worst]}]"
  }
}

# ROUTING
# A signal net with two pins or more must have a wire.
set nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] ne "NULL"} { incr routed_nets }
}
puts $summary "nets $nets"
puts $summary "routed_nets $routed_nets"
set routed [expr {[design_is_routed] && $routed_nets == $nets}]
puts $summary "routed $routed"
if {!$routed} { set failed 1 }

# The router writes one "violation type" line for each DRC marker it leaves.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  set markers [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  puts $summary "drc_markers $markers"
  if {$markers > 0} { set failed 1 }
} else {
  puts $summary "drc_markers missing"
  set failed 1
}

puts $summary "verdict [expr {$failed ? {fail} : {pass}}]"
close $summary
