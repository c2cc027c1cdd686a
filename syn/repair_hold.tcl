# Each pass may add buffers up to the cell count. A pass that reaches that
# limit stops with an error, and the next one goes on from there. Hold is
# judged at sign-off.
foreach pass {1 2 3} {
  if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100} message]} {
    puts "hold repair pass $pass: $message"
  } else {
    break
  }
}
detailed_placement
check_placement -verbose
