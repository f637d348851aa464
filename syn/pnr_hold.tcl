# HOLD REPAIR
# Inputs are launched at the ideal clock edge while the flops and RAM macros behind them
# see the whole clock tree, so most hold buffers sit on input paths. Repair is run again
# with a higher buffer cap than the flow's own, then the cells are legalized.
repair_timing -hold -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
