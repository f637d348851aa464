# HOLD REPAIR
# Inputs are launched at the ideal clock edge while the flops and RAM macros behind them
# see the whole clock tree, so most hold buffers sit on input paths. Repair is run again
# with a higher buffer cap than the flow's own (HOLD_BUFFER_PERCENT, 60 by default),
# then the cells are legalized.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
repair_timing -hold -max_buffer_percent $buffer_percent -verbose
detailed_placement
check_placement -verbose
