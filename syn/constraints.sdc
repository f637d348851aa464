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

# The neighbour's register hangs on the same clock tree as the unit's own. Port
# delays therefore count from the arrival of clk at the clock pin of one of the
# unit's registers, which includes the insertion delay of the tree at each corner
# once the clock is propagated. While clk is ideal this is the clock edge. A unit
# without registers keeps the ideal edge.
set reference_pin {}
set register_clock_pins [all_registers -edge_triggered -clock_pins]
if {[llength $register_clock_pins] > 0} {
  set reference_pin [list -reference_pin [lindex $register_clock_pins 0]]
}

# Resets are timed as data pins because they are not buffered before placement.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk {*}$reference_pin -max $port_max_delay $data_inputs
set_input_delay -clock clk {*}$reference_pin -min $port_min_delay $data_inputs
set_output_delay -clock clk {*}$reference_pin -max $port_max_delay [all_outputs]
set_output_delay -clock clk {*}$reference_pin -min $port_min_delay [all_outputs]
