# HOLD REPAIR
# Hold is repaired again with a higher buffer cap than the flow's own
# (HOLD_BUFFER_PERCENT, 60 by default), because the flow's cap of 20 % new buffers
# stopped short of closing hold on units with many RAM macros. Then the cells are
# legalized.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent $buffer_percent -verbose
detailed_placement
check_placement -verbose
