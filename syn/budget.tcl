# Arrival and required time at every port bit of every unit instance of the
# synthesized engine, timed with the engine's constraints alone.
foreach library $::env(BUDGET_LIBS) { read_liberty $library }
read_verilog $::env(BUDGET_NETLIST)
link_design kv_engine
read_sdc $::env(BUDGET_SDC)

# Times are in ps. An unconstrained bit is written as a dash.
proc time_of {pin property} {
  set value [get_property $pin $property]
  if {$value eq "" || abs($value) > 1e6} { return - }
  return [format %.1f $value]
}

# PORT BITS
set output [open $::env(BUDGET_OUTPUT) w]
set written 0
foreach unit [get_cells u_*] {
  set instance [get_full_name $unit]
  foreach pin [get_pins -of_objects $unit] {
    set direction [get_property $pin direction]
    if {$direction ni {input output}} { continue }
    set name [string map {" " "" "\\" ""} [get_property $pin name]]
    puts $output [join [list pin $instance $name $direction \
      [time_of $pin arrival_max] [time_of $pin required_max] [time_of $pin slack_max]] " "]
    incr written
  }
}
close $output
if {$written == 0} { error "budget.tcl: no unit port in $::env(BUDGET_NETLIST)" }
puts "budget: $written unit port bits"
