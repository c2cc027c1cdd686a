# Core clock, 360 MHz
set clock_period 2778
set uncertainty 100
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty $uncertainty [get_clocks core_clk]

# ENGINE PORTS
# The delays of kv_engine.sdc, first match wins: pattern, max, min (ps)
set engine_input_delays {
  {wb*       1700 50}
  {fe_uop*    300 50}
  {fe_count*  300 50}
  {*          500 50}
}
set engine_output_delays {
  {*          700 -50}
}

# BUDGET BETWEEN UNITS
# Each path between units is split once: the driving unit's output must be
# settled at the share below after its clock, the wire allowance follows,
# and the loading unit has the rest of the cycle. First match wins.
#   driver           load             share  wire (ps)
set budget {
  {*                 *                1200   150}
}

# An output must not change before hold_share after its clock, and the
# loading unit counts on that. The check at the output adds the clock
# uncertainty to its delay, so the delay leaves it out, and the uncertainty
# is counted once on each path between units.
set hold_share 100

proc budget_entry {driver load} {
  foreach entry $::budget {
    lassign $entry driver_pattern load_pattern share wire
    if {[string match $driver_pattern $driver] && [string match $load_pattern $load]} {
      return [list $share $wire]
    }
  }
  error "kv_unit.sdc: no budget for $driver to $load"
}

proc engine_delay {table port} {
  foreach entry $table {
    lassign $entry pattern max min
    if {[string match $pattern $port]} { return [list $max $min] }
  }
  error "kv_unit.sdc: no engine delay for $port"
}

# PORT TABLE
# One line per port of the unit: name, direction, then the engine ports and
# units at the other end (engine:NAME, unit:INSTANCE). It is written from the
# synthesized engine into UNIT_PORTS.
set unit $::env(UNIT)
set table_file [open $::env(UNIT_PORTS) r]
set port_lines [split [read $table_file] \n]
close $table_file

# Port delays count from the clock's arrival at one of the unit's registers,
# which is the tree's latency at each corner once the tree is built.
set reference [lindex [all_registers -clock_pins] 0]
if {$reference eq ""} { error "kv_unit.sdc: $unit has no register" }

set ported 0
foreach line $port_lines {
  if {[llength $line] == 0} { continue }
  set peers [lassign $line name direction]
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} { error "kv_unit.sdc: no port $name in $unit" }
  if {$name eq "clk"} { continue }

  set max 0
  set min {}
  foreach peer $peers {
    lassign [split $peer :] kind other
    if {$direction eq "input"} {
      if {$kind eq "engine"} {
        lassign [engine_delay $engine_input_delays $other] peer_max peer_min
      } else {
        lassign [budget_entry $other $unit] share wire
        set peer_max [expr {$share + $wire}]
        set peer_min $hold_share
      }
    } else {
      if {$kind eq "engine"} {
        lassign [engine_delay $engine_output_delays $other] peer_max peer_min
      } else {
        lassign [budget_entry $unit $other] share wire
        set peer_max [expr {$clock_period - $share}]
        set peer_min [expr {$uncertainty - $hold_share}]
      }
    }
    set max [expr {max($max, $peer_max)}]
    set min [expr {$min eq {} ? $peer_min : min($min, $peer_min)}]
  }

  # A port with no other end in the engine (a constant or an open output)
  # takes the budget of a path between units.
  if {[llength $peers] == 0} {
    lassign [budget_entry * *] share wire
    if {$direction eq "input"} {
      set max [expr {$share + $wire}]
      set min $hold_share
    } else {
      set max [expr {$clock_period - $share}]
      set min [expr {$uncertainty - $hold_share}]
    }
  }

  if {$direction eq "input"} {
    set_input_delay -clock core_clk -reference_pin $reference -max $max $ports
    set_input_delay -clock core_clk -reference_pin $reference -min $min $ports
  } else {
    set_output_delay -clock core_clk -reference_pin $reference -max $max $ports
    set_output_delay -clock core_clk -reference_pin $reference -min $min $ports
    set_load 2 $ports
  }
  incr ported
}
if {$ported == 0} { error "kv_unit.sdc: no port of $unit in $::env(UNIT_PORTS)" }
