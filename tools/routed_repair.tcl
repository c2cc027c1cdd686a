# REPAIR ON ROUTED WIRES
# Runs before the filler cells, on the detailed routes. The margins cover the
# difference between the repair's selective extraction and the full one of
# sign-off.
set_dont_use $::env(DONT_USE_CELLS)
source $::env(FASTROUTE_TCL)
set_propagated_clock [all_clocks]
repair_routed_timing -setup_margin 5 -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -droute_end_iter $::env(DETAILED_ROUTE_END_ITERATION) -verbose 1]

# DRC OF THE FINAL WIRES
# A round that the repair takes back has been routed already, so the report
# of the last router call need not match the wires that stay. The report that
# sign-off counts is written again from the design as it is.
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt

# Sign-off counts the lines that begin with "violation type", so a report
# with faults in another form must not pass as clean.
set channel [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set report [read $channel]
close $channel
if {[string trim $report] ne "" && ![regexp -line {^\s*violation type} $report]} {
  error "routed_repair.tcl: the DRC report of drt::check_drc is not in the router's form"
}
