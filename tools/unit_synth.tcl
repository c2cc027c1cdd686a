# ARGUMENTS
array set opt {netlist {} module {} sdc {} out {} threads 1 read_dir {}}
set libraries {}
set dont_use {}
foreach {key value} $argv {
  switch -- $key {
    -lib { lappend libraries $value }
    -dont_use { lappend dont_use $value }
    -netlist - -module - -sdc - -out - -threads - -read_dir {
      set opt([string range $key 1 end]) $value
    }
    default { error "unit_synth.tcl: unknown word $key" }
  }
}
foreach key {netlist module sdc out read_dir} {
  if {$opt($key) eq ""} { error "unit_synth.tcl: -$key is needed" }
}
if {[llength $libraries] == 0} { error "unit_synth.tcl: no -lib given" }
file mkdir $opt(out)

# DESIGN
# The unit's module as the synthesis of the engine built it, with the port
# delays of its layout. The SDC reads its tables from the folder given.
set_thread_count $opt(threads)
foreach library $libraries { read_liberty $library }
if {[llength $dont_use] > 0} { set_dont_use $dont_use }
set_design_rules -same_polarity
read_verilog $opt(netlist)
link_design $opt(module)
read_sdc -read_dir $opt(read_dir) $opt(sdc)

synthesize

# REPORTS
report_checks -path_count 10 -digits 1 > $opt(out)/paths.txt
report_checks -path_count 10 -digits 1 -format end > $opt(out)/endpoints.txt
set channel [open $opt(out)/summary.txt w]
puts $channel "cells [llength [get_cells *]]"
puts $channel "registers [llength [all_registers -cells]]"
puts $channel "wns_ps [format %.1f [worst_slack -max]]"
puts $channel "tns_ps [format %.1f [total_negative_slack -max]]"
close $channel
write_netlist $opt(out)/$opt(module).v
