# SUPPLY CHECK
# The flow does not check the grid, and a block whose pins the grid misses would float.
# The check runs before placement, so it covers the grid and the placed macros and blocks.
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net -floorplanning} message]} {
    puts "supply check of $net failed: $message"
  } else {
    puts "supply check of $net passed"
  }
}
