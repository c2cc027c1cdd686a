# Each pass may add buffers up to the cell count. A pass that reaches that
# limit stops with an error, and the next one goes on from there. Hold is
# judged at sign-off.
# Hold is repaired even where it costs setup. On outputs launched from a
# register with an early share the setup and hold windows overlap at WC and
# BC, and without this the repair left hold failing there. A hold miss
# cannot be recovered by a slower clock, so setup carries the miss instead.
foreach pass {1 2 3} {
  if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
                -allow_setup_violations} message]} {
    puts "hold repair pass $pass: $message"
  } else {
    break
  }
}
detailed_placement
check_placement -verbose
