# Arrival and required time at every port bit of every unit instance of the
# synthesized engine, timed with the engine's constraints alone, and the
# units that the worst path through each unit output passes.
foreach library $::env(BUDGET_LIBS) { read_liberty $library }
read_verilog $::env(BUDGET_NETLIST)
link_design kv_engine
read_sdc $::env(BUDGET_SDC)

# WIRE AT EVERY UNIT INPUT
# Each net into a unit is given the wire allowance and the floor of the
# loading unit, so the arrival at an output holds one of each for every
# unit boundary behind it on its latest path.
set crossing $::env(BUDGET_CROSSING)
set crossings 0
set missing 0
foreach unit [get_cells u_*] {
  set instance [get_full_name $unit]
  foreach pin [get_pins -of_objects $unit] {
    if {[get_property $pin direction] ne "input"} { continue }
    set outer [get_nets -quiet -of_objects $pin]
    set inner [get_nets -quiet "$instance/[get_property $pin name]"]
    if {$outer eq "" || $inner eq ""} { incr missing; continue }
    set drivers {}
    foreach other [get_pins -quiet -of_objects $outer] {
      if {[get_property $other direction] ne "output"} { continue }
      if {![get_property $other is_hierarchical]} {
        lappend drivers $other
        continue
      }
      set source [get_nets -quiet "[get_full_name [get_property $other instance]]/[get_property $other name]"]
      foreach leaf [get_pins -quiet -of_objects $source] {
        if {[get_property $leaf direction] eq "output" && ![get_property $leaf is_hierarchical]} {
          lappend drivers $leaf
        }
      }
    }
    set loads {}
    foreach leaf [get_pins -quiet -of_objects $inner] {
      if {[get_property $leaf direction] eq "input" && ![get_property $leaf is_hierarchical]} {
        lappend loads $leaf
      }
    }
    if {[llength $drivers] == 0 || [llength $loads] == 0} { continue }
    set_assigned_delay -net -from $drivers -to $loads $crossing
    incr crossings
  }
}
puts "budget: $crossing ps on $crossings unit input bits, $missing bits without a net"

# Times are in ps. An unconstrained bit is written as a dash.
proc time_of {pin property} {
  set value [get_property $pin $property]
  if {$value eq "" || abs($value) > 1e6} { return - }
  return [format %.1f $value]
}

# PORT BITS
set output [open $::env(BUDGET_OUTPUT) w]
set worst_bits [dict create]
foreach unit [get_cells u_*] {
  set instance [get_full_name $unit]
  foreach pin [get_pins -of_objects $unit] {
    set direction [get_property $pin direction]
    if {$direction ni {input output}} { continue }
    set name [string map {" " "" "\\" ""} [get_property $pin name]]
    set slack [time_of $pin slack_max]
    puts $output [join [list pin $instance $name $direction \
      [time_of $pin arrival_max] [time_of $pin required_max] $slack] " "]
    if {$direction eq "output" && $slack ne "-"} {
      set key "$instance [regsub {\[\d+\]$} $name {}]"
      if {![dict exists $worst_bits $key] || $slack < [lindex [dict get $worst_bits $key] 1]} {
        dict set worst_bits $key [list $pin $slack]
      }
    }
  }
}

# WORST PATH OF EACH OUTPUT
# The units along the path, in order, each with the arrival where the path
# leaves it and the net it leaves on (the port, for a unit).
dict for {key worst} $worst_bits {
  lassign $worst pin slack
  set path [lindex [find_timing_paths -through $pin -path_delay max] 0]
  if {$path eq ""} { continue }
  set visits {}
  set current {}
  set leaving {}
  set net -
  foreach point [get_property $path points] {
    set point_pin [get_property $point pin]
    set name [get_full_name $point_pin]
    set owner [expr {[regexp {^(u_[^/]+)/} $name -> found] ? $found : "engine"}]
    if {$owner ne $current} {
      if {$current ne ""} { lappend visits "$current:$leaving:$net" }
      set current $owner
    }
    set leaving [format %.1f [get_property $point arrival]]
    set point_net [get_nets -quiet -of_objects $point_pin]
    set net [expr {$point_net eq "" ? "-" : [string map {" " "" "\\" ""} [get_full_name $point_net]]}]
  }
  lappend visits "$current:$leaving:$net"
  puts $output [join [list path {*}$key $slack {*}$visits] " "]
}
close $output
