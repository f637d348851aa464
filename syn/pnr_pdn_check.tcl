# SUPPLY CHECK
# The flow does not check the grid, and a block whose pins the grid misses would float.
# The check runs before placement, so it covers the grid and the placed macros and blocks.
# A net that fails, or whose check cannot run, stops the step. The result of each net is
# written to 2_4_supply.txt, which the report requires for a unit with blocks.
set supply_failed {}
set supply_result [open $::env(REPORTS_DIR)/2_4_supply.txt w]
foreach net {VDD VSS} {
  set fault_file $::env(REPORTS_DIR)/2_4_supply_$net.rpt
  file delete $fault_file
  if {[catch {check_power_grid -net $net -floorplanning -error_file $fault_file} message]} {
    puts "supply check of $net failed: $message"
    puts $supply_result "$net fail"
    lappend supply_failed $net
  } else {
    puts "supply check of $net passed"
    puts $supply_result "$net pass"
  }
}
close $supply_result

if {[llength $supply_failed] > 0} {
  error "supply check failed on [join $supply_failed { and }], faults in\
    $::env(REPORTS_DIR)/2_4_supply_<net>.rpt"
}
