# ARGUMENTS
array set opt {params {} blackboxes {} keep {} dont_use {} files {} libdir {} incdir {} threads 1}
foreach word $argv {
  set split_at [string first = $word]
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
}
set out $opt(out)
file mkdir $out
set_thread_count $opt(threads)

# LIBRARIES
read_liberty {*}$opt(libs)
if {[llength $opt(dont_use)] > 0} {
  set_dont_use -quiet $opt(dont_use)
}

# SOURCES
set rtl_options [list -top $opt(top)]
foreach dir $opt(incdir) {
  lappend rtl_options -include $dir
}
foreach dir $opt(libdir) {
  lappend rtl_options -library_dir $dir
}
foreach param $opt(params) {
  lappend rtl_options -parameter $param
}

# RAM wrappers stay instances, so layout can place a macro in each.
foreach box $opt(blackboxes) {
  lappend rtl_options -blackbox $box
}

# Kept modules are built once per parameter set and keep their ports, so a whole-top run
# needs far less memory than a flat one. Paths across their borders are still timed.
if {[llength $opt(keep)] > 0} {
  set_keep_hierarchy -ports {*}$opt(keep)
}
read_rtl {*}$rtl_options {*}$opt(files)

# Registers keep their polarity so the netlist can be proved against the RTL.
set_design_rules -same_polarity
read_sdc $opt(sdc)

# BUILD
synthesize -stages $out/stages
write_netlist $out/$opt(top).v

# REPORTS
report_cell_usage > $out/cells.rpt
report_results > $out/timing.rpt
report_checks -path_count 10 >> $out/timing.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# SUMMARY
# The estimate adds port buffers, a clock tree and buffered wide nets, and it
# also times the pins of the RAM black boxes, which the plain timer leaves out.
# Its figure for the whole design is the FLOW-040 note in the log. The paths of
# estimate.rpt are per kept module, with budgets at the module ports.
set estimate_slack 1e30
set report [open $opt(log)]
foreach line [split [read $report] "\n"] {
  if {[regexp {FLOW-040\].* met with (-?[0-9.]+) ps to spare} $line -> slack]} {
    set estimate_slack $slack
  } elseif {[regexp {FLOW-040\].* missed by (-?[0-9.]+) ps} $line -> slack]} {
    set estimate_slack [expr {-$slack}]
  } elseif {[regexp {FLOW-040\].* no timed path has logic on it} $line]} {
    set estimate_slack none
  }
}
close $report

set design_area ""
set report [open $out/timing.rpt]
foreach line [split [read $report] "\n"] {
  regexp {^area ([0-9.]+)} $line -> design_area
}
close $report
if {$design_area eq "" || $estimate_slack == 1e30} {
  error "timing.rpt lacks the area or the log lacks the estimate of the whole design"
}

# A plain name and value a line, which the make targets print as they stand.
set summary [open $out/summary.txt w]
puts $summary [format "top                %s" $opt(top)]
puts $summary [format "parameters         %s" [expr {[llength $opt(params)] ? [join $opt(params)] : "default"}]]
puts $summary [format "cells              %d" [llength [get_cells *]]]
puts $summary [format "flops              %d" [llength [all_registers]]]
puts $summary [format "area_um2           %.0f" $design_area]
# A design of wires and ties alone, such as an engine whose stages are blocks, has no
# timed path, and the timer gives it a slack of 1e30. Both slacks are then written as none.
set setup_slack [worst_slack -max]
puts $summary [format "setup_wns_ps       %s" [expr {$setup_slack < 1e29 ? [format %.0f $setup_slack] : "none"}]]
puts $summary [format "estimate_wns_ps    %s" [expr {$estimate_slack eq "none" ? "none" : [format %.0f $estimate_slack]}]]
close $summary
