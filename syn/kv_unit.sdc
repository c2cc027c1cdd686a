# Core clock, 360 MHz
set clock_period 2778
set uncertainty 100
set hold_uncertainty 30
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $uncertainty [get_clocks core_clk]

# Hold inside a unit gets less uncertainty than setup. Clock jitter does not
# enter a check between launch and capture on the same edge, and after clock
# tree synthesis the skew is in the propagated clock.
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# Hold at the ports keeps the full setup uncertainty, because the unit at the
# other end has its own clock tree. Every minimum port delay below is lowered
# by the difference, so the port checks add up as they would with 100 ps.
set port_hold_extra [expr {$uncertainty - $hold_uncertainty}]

# ENGINE PORTS
# The delays of kv_engine.sdc, first match wins: pattern, max, min (ps)
set engine_input_delays {
  {wb*       1700 50}
  {*          500 50}
}
set engine_output_delays {
  {*          700 -50}
}

# BUDGET BETWEEN UNITS
# Every bit that crosses to another unit has one share of the cycle, the
# time after the clock by which the driving unit's output has settled, with
# the wire allowance after it. make pnr-budget derives the shares from the
# synthesis that keeps the units and writes the unit's delays into
# UNIT_DELAYS, one line per run of bits: direction, port, bits, maximum
# delay (ps). An output's delay is the period less its share, an input's
# the share plus the wire allowance.
set unit_delays [dict create]
set delay_file [open $::env(UNIT_DELAYS) r]
foreach line [split [read $delay_file] \n] {
  if {[llength $line] == 0} { continue }
  if {[llength $line] != 4} { error "kv_unit.sdc: line not understood in $::env(UNIT_DELAYS): $line" }
  lassign $line direction port runs delay
  foreach run [split $runs ,] {
    lassign [split $run -] low high
    if {$high eq ""} { set high $low }
    for {set bit $low} {$bit <= $high} {incr bit} { dict set unit_delays $port $bit $delay }
  }
}
close $delay_file

# An output must not change before hold_share after its clock, and the
# loading unit counts on that. The check at the output adds the clock
# uncertainty to its delay, so the output's delay leaves it out, and the
# uncertainty is counted once on each side.
set hold_share 100

proc engine_delay {table port} {
  foreach entry $table {
    lassign $entry pattern max min
    if {[string match $pattern $port]} { return [list $max $min] }
  }
  error "kv_unit.sdc: no engine delay for $port"
}

# PORT TABLE
# One line per port of the unit: name, direction, then the engine ports and
# unit ports at the other end (engine:NAME, unit:INSTANCE:PORT). It is
# written from the synthesized engine into UNIT_PORTS.
set unit $::env(UNIT)
set table_file [open $::env(UNIT_PORTS) r]
set port_lines [split [read $table_file] \n]
close $table_file

# Port delays count from the clock's arrival at one of the unit's registers,
# which is the tree's latency at each corner once the tree is built.
set reference [lindex [all_registers -clock_pins] 0]
if {$reference eq ""} { error "kv_unit.sdc: $unit has no register" }

proc port_delay {direction ports max min} {
  if {$direction eq "input"} {
    set_input_delay -clock core_clk -reference_pin $::reference -max $max $ports
    set_input_delay -clock core_clk -reference_pin $::reference -min $min $ports
  } else {
    set_output_delay -clock core_clk -reference_pin $::reference -max $max $ports
    set_output_delay -clock core_clk -reference_pin $::reference -min $min $ports
    set_load 2 $ports
  }
}

# IDLE BITS
# A bit with no path of the engine through it (a constant input, an open
# output, a bit whose other end reaches nothing) gets the whole cycle, with
# the minimum delays of a crossing bit. The lines below replace these
# delays on every bit that has a share.
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} { port_delay input $port 0 [expr {$hold_share - $port_hold_extra}] }
}
port_delay output [all_outputs] 0 [expr {$uncertainty - $hold_share - $port_hold_extra}]

set ported 0
foreach line $port_lines {
  if {[llength $line] == 0} { continue }
  set peers [lassign $line name direction]
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} { error "kv_unit.sdc: no port $name in $unit" }
  if {$name eq "clk"} { continue }

  # Engine ports at the other end, for the whole port
  set engine_max {}
  set engine_min {}
  foreach peer $peers {
    lassign [split $peer :] kind other
    if {$kind ne "engine"} { continue }
    set table [expr {$direction eq "input" ? $engine_input_delays : $engine_output_delays}]
    lassign [engine_delay $table $other] peer_max peer_min
    set engine_max [expr {$engine_max eq {} ? $peer_max : max($engine_max, $peer_max)}]
    set engine_min [expr {$engine_min eq {} ? $peer_min : min($engine_min, $peer_min)}]
  }
  set unit_min [expr {$direction eq "input" ? $hold_share : $uncertainty - $hold_share}]

  # Bits between units, each with its own delay
  if {$engine_max ne {}} {
    port_delay $direction $ports $engine_max [expr {$engine_min - $port_hold_extra}]
    incr ported
  }
  if {![dict exists $unit_delays $name]} { continue }
  set bits [dict get $unit_delays $name]
  set min [expr {($engine_min eq {} ? $unit_min : min($engine_min, $unit_min)) - $port_hold_extra}]
  set by_bit [dict create]
  foreach port $ports {
    set bit [expr {[regexp {\[(\d+)\]$} [get_full_name $port] -> index] ? $index : 0}]
    dict set by_bit $bit $port
  }
  set shared [lsort -unique [dict values $bits]]
  if {[llength $shared] == 1 && [dict size $bits] == [dict size $by_bit]} {
    set max [expr {$engine_max eq {} ? [lindex $shared 0] : max($engine_max, [lindex $shared 0])}]
    port_delay $direction $ports $max $min
  } else {
    dict for {bit delay} $bits {
      if {![dict exists $by_bit $bit]} { error "kv_unit.sdc: no bit $bit of port $name in $unit" }
      set max [expr {$engine_max eq {} ? $delay : max($engine_max, $delay)}]
      port_delay $direction [dict get $by_bit $bit] $max $min
    }
  }
  incr ported
}
if {$ported == 0} { error "kv_unit.sdc: no port of $unit in $::env(UNIT_PORTS)" }
