# INPUTS
# The environment names the Liberty files, the netlists of the top and of the units
# built apart, the top, the SDC and the output folder.
foreach lib $::env(TIME_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(TIME_NETLISTS) {
  read_verilog $netlist
}

# RAM wrappers have no Liberty model yet and link as empty boxes.
link_design $::env(TIME_TOP)
read_sdc $::env(TIME_SDC)

# REPORTS
set out $::env(TIME_OUT)
report_checks -path_delay max -group_path_count 10 > $out/timing_top.rpt
report_design_area > $out/area_top.rpt

set area_file [open $out/area_top.rpt]
set design_area ""
foreach line [split [read $area_file] "\n"] {
  regexp {Design area ([0-9.]+)} $line -> design_area
}
close $area_file
if {$design_area eq ""} {
  error "area_top.rpt lacks the design area"
}

set summary [open $out/summary_top.txt w]
puts $summary [format "top                %s" $::env(TIME_TOP)]
puts $summary [format "cells              %d" [llength [get_cells -hierarchical -filter {is_hierarchical == false} *]]]
puts $summary [format "flops              %d" [llength [all_registers]]]
puts $summary [format "area_um2           %.0f" $design_area]
puts $summary [format "setup_wns_ps       %.0f" [worst_slack -max]]
close $summary
