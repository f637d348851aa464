# Figures of the finished layout for syn/pnr_report.py, one name and value a line.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

# CELLS AND AREA
# Fill, tap and decap cells are left out of the count and of the area.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# UNROUTED NETS
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}

# SUMMARY
set summary [open $::env(REPORTS_DIR)/6_summary.txt w]
puts $summary [format "cells              %d" $cells]
puts $summary [format "macros             %d" $macros]
puts $summary [format "cell_area_um2      %.1f" $cell_area]
puts $summary [format "macro_area_um2     %.1f" $macro_area]
puts $summary [format "core_area_um2      %.1f" $core_area]
puts $summary [format "utilization_pct    %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $summary [format "unrouted_nets      %d" $unrouted]
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_ws_ps_%-6s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_ws_ps_%-7s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $summary
