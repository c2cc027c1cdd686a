# ARGUMENTS
array set opt {top kv_engine threads 1 stages {} files {} sdc {} out {}}
set libraries {}
set dont_use {}
set kept {}
set boxes {}
foreach {key value} $argv {
  switch -- $key {
    -lib { lappend libraries $value }
    -dont_use { lappend dont_use $value }
    -keep { lappend kept $value }
    -blackbox { lappend boxes $value }
    -files - -sdc - -out - -top - -threads - -stages {
      set opt([string range $key 1 end]) $value
    }
    default { error "synth.tcl: unknown word $key" }
  }
}
foreach key {files sdc out} {
  if {$opt($key) eq ""} { error "synth.tcl: -$key is needed" }
}
if {[llength $libraries] == 0} { error "synth.tcl: no -lib given" }
file mkdir $opt(out)

# FILE LIST
# Paths in a list count from the folder of that list, as with -F.
set sources {}
set defines {}
set include_dirs {}
proc read_file_list {path} {
  global sources defines include_dirs
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] { lappend words $word }
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      read_file_list [file join $folder [lindex $words $i]]
    } elseif {[string match +define+* $word]} {
      foreach item [lrange [split $word +] 2 end] {
        if {$item ne ""} { lappend defines $item }
      }
    } elseif {[string match +incdir+* $word]} {
      foreach item [lrange [split $word +] 2 end] {
        if {$item ne ""} { lappend include_dirs [file join $folder $item] }
      }
    } else {
      lappend sources [file normalize [file join $folder $word]]
    }
  }
}
read_file_list $opt(files)

# LIBRARIES
# The first library sets the time unit, so a standard-cell library must come first.
set_thread_count $opt(threads)
foreach library $libraries { read_liberty $library }
if {[llength $dont_use] > 0} { set_dont_use $dont_use }

# DESIGN
# Register files, reorder buffer payload and checkpoints are flop arrays by
# design, so the memory limit is lifted far above the largest of them.
set_memory_limit 4194304
set read_options [list -top $opt(top) -ignore_assertions]
foreach define $defines { lappend read_options -define $define }
foreach folder $include_dirs { lappend read_options -include $folder }
foreach box $boxes { lappend read_options -blackbox $box }
if {[llength $boxes] > 0} { lappend read_options -boxes_by_parameters }
read_rtl {*}$read_options $sources

# Kept units have the ports of their text, interfaces split by member, and
# nothing is optimized across them, so each can be proved in its place.
if {[llength $kept] > 0} { set_keep_hierarchy -ports {*}$kept }

# Registers keep the polarity of the source, so the equivalence check can pair them.
set_design_rules -same_polarity
read_sdc $opt(sdc)

# SYNTHESIS
if {$opt(stages) ne ""} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# REPORTS
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/cells.txt
report_design_area > $opt(out)/area.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count 10 -digits 1 > $opt(out)/paths.txt
report_checks -path_count 10 -digits 1 -format end > $opt(out)/endpoints.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $opt(out)/limits.txt

# WATCHED PATHS
# The wakeup-select loop ends at the ready bits and shadow masks of the
# queues, the map lookup starts at the CAM entries, and the bypass runs from the writeback
# inputs to the issue flops. Only the integer queues wake from their own
# pick, so their loop is watched from their registers, within a queue and
# from queue A into queue B. The FP queue wakes the others from flops
# only, and fp_wake shows that path. rn1_keys runs from the front end's
# offers and thread select's flops through the fit into the RN1 lookup
# keys, whose alignment is the one mux allowed after the fit. A pattern
# that finds no register would report the worst path of the whole design,
# so it is reported as missing.
# Below a kept unit the first level is joined by a slash, not a dot. The
# queues may also sit one level down, in the scheduler cluster.
proc unit_cells {pattern} {
  set kept [regsub {\.} $pattern /]
  set found [dict create]
  foreach cell [get_cells -quiet [list $pattern $kept *.$pattern */$pattern]] {
    dict set found [get_full_name $cell] $cell
  }
  return [dict values $found]
}
proc unit_registers {pattern} {
  set names [dict create]
  foreach cell [unit_cells $pattern] { dict set names [get_full_name $cell] 1 }
  set found {}
  foreach register [all_registers -cells] {
    if {[dict exists $names [get_full_name $register]]} { lappend found $register }
  }
  return $found
}
set int_ready [unit_cells u_int_sched_*.u_core.ready_q*]
set mem_ready [unit_cells u_mem_sched.u_core.ready_q*]
set front_offers [get_ports -quiet {fe_uop* fe_count*}]
set watched [dict create \
  select_int [list -from [unit_registers u_int_sched_*.u_core.*] -to $int_ready] \
  select_int_cross [list -from [unit_registers u_int_sched_a.u_core.*] \
    -to [unit_cells u_int_sched_b.u_core.ready_q*]] \
  select_fp [list -to [unit_cells u_fp_sched.u_core.ready_q*]] \
  select_mem [list -to $mem_ready] \
  fp_wake [list -from [unit_registers u_fp_sched.*] -to [concat $int_ready $mem_ready]] \
  mask_int [list -to [unit_cells u_int_sched_*.u_core.mask_q*]] \
  mask_fp [list -to [unit_cells u_fp_sched.u_core.mask_q*]] \
  mask_mem [list -to [unit_cells u_mem_sched.u_core.mask_q*]] \
  cam_int [list -from [unit_cells u_rename_cluster.u_rename.u_int_cam.*]] \
  cam_fp [list -from [unit_cells u_rename_cluster.u_rename.u_fp_cam.*]] \
  wb_operand [list -from [get_ports -quiet wb*] -to [unit_cells u_regread.iss_q*]] \
  rn1_keys [list -from [concat $front_offers [unit_registers u_rename_cluster.u_thread_select.*]] \
    -to [unit_registers u_rename_cluster.u_thread_select.u_rn1.key_q*]]]
proc report_worst {options file} {
  foreach {option objects} $options {
    if {[llength $objects] == 0} {
      close [open $file w]
      return
    }
  }
  report_checks {*}$options -path_count 1 -digits 1 > $file
}
dict for {name options} $watched { report_worst $options $opt(out)/watch_$name.txt }

# PATH GROUPS
# Register to register, from the inputs and to the outputs. An empty list
# would report the worst path of the whole design, and a group with no
# timed path has no slack line, so both are written as missing.
set groups [dict create \
  reg [list -from [all_registers -clock_pins] -to [all_registers -data_pins]] \
  in [list -from [all_inputs -no_clocks]] \
  out [list -to [all_outputs]]]
dict for {name options} $groups { report_worst $options $opt(out)/group_$name.txt }

# Worst path into the registers of each top-level unit
set units {}
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  if {[regexp {^(u_[^./]+)[./]} $name -> unit]} { dict set units $unit 1 }
}
set units [lsort [dict keys $units]]
foreach unit $units {
  report_checks -to [get_cells -quiet [list $unit.* $unit/*]] -path_count 1 -digits 1 > $opt(out)/unit_$unit.txt
}

# One entry per reported path: slack, cell levels, start point and end point.
proc read_paths {file} {
  set paths {}
  set path {}
  set channel [open $file r]
  foreach line [split [read $channel] \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set path [dict create end $end slack $slack levels 0 start ?]
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      dict set path start $start
    } elseif {[regexp { -> } $line] && $path ne {}} {
      dict incr path levels
    } elseif {[regexp -nocase {slack \((met|violated)\)} $line] && $path ne {}} {
      lappend paths "[dict get $path slack] [dict get $path levels] [dict get $path start] [dict get $path end]"
      set path {}
    }
  }
  close $channel
  return $paths
}

# SUMMARY
# Black boxes have no area and are not counted.
set cells {}
set area 0.0
foreach cell [get_cells *] {
  set cell_area [get_property $cell area]
  if {$cell_area eq ""} { continue }
  lappend cells $cell
  set area [expr {$area + $cell_area}]
}
set registers [all_registers -cells]
set channel [open $opt(out)/summary.txt w]
puts $channel "cells [llength $cells]"
puts $channel "registers [llength $registers]"
puts $channel "area_um2 [format %.1f $area]"
puts $channel "wns_ps [format %.1f [worst_slack -max]]"
puts $channel "tns_ps [format %.1f [total_negative_slack -max]]"
foreach name [dict keys $groups] {
  set paths [read_paths $opt(out)/group_$name.txt]
  puts $channel "wns_${name}_ps [expr {[llength $paths] ? [lindex $paths 0 0] : {missing}}]"
}
foreach path [read_paths $opt(out)/paths.txt] { puts $channel "path $path" }
foreach name [dict keys $watched] {
  set paths [read_paths $opt(out)/watch_$name.txt]
  puts $channel "watch_$name [expr {[llength $paths] ? [lindex $paths 0] : {missing}}]"
}
foreach unit $units {
  set paths [read_paths $opt(out)/unit_$unit.txt]
  puts $channel "unit $unit [expr {[llength $paths] ? [lindex $paths 0] : {none}}]"
}
close $channel

write_netlist $opt(out)/$opt(top).v
