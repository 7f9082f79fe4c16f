# Hold repair again behind the clock tree, past the resizer's default cap
# of new buffers at 20% of the cells. Outputs must hold 70 ps past the edge
# and take several buffers each, so the first repair can stop at that cap.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
