# CLOCK
set clock_period 4545
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Every port of a unit meets a register of the neighbouring unit across top-level
# wiring, so 30 % of the period is given to the far side and 70 % stays with the
# unit. The 20 ps minimum lies below the fastest clock-to-output of a flop at the
# fast corner (about 34 ps), so hold is checked with margin against a neighbour
# that launches straight from a register.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay 20

# Resets are timed as data pins because they are not buffered before placement.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]
