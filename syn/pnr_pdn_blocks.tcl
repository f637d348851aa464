# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# BLOCKS
# A block without blocks of its own is routed up to M6 and has its supply pins on M6. A
# block that holds blocks is routed up to M7 and has its pins on M7. The unit's grid
# adds stripes on the layer above the pins, the only ones that cross the blocks.
set block_masters {}
set pin_layers {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && ![string match fake* [$master getName]]} {
    lappend block_masters [$master getName]
    foreach mpin [[$master findMTerm VDD] getMPins] {
      foreach box [$mpin getGeometry] {
        lappend pin_layers [[$box getTechLayer] getName]
      }
    }
  }
}
set block_masters [lsort -unique $block_masters]
set pin_layers [lsort -unique $pin_layers]
if {[llength $pin_layers] > 1} {
  error "blocks have their supply pins on more than one layer: $pin_layers"
}
set top_layer [expr {$pin_layers eq "M7" ? "M8" : "M7"}]

# CORE GRID
# The standard grid on M1, M2, M5 and M6, and one more on M7, and on M8 over blocks
# that hold blocks.
define_pdn_grid -name {core} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
if {$top_layer eq "M8"} {
  add_pdn_stripe -grid {core} -layer {M8} -width {0.32} -spacing {0.16} -pitch {10.8} -offset {2.0}
}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}
if {$top_layer eq "M8"} {
  add_pdn_connect -grid {core} -layers {M7 M8}
}

if {[llength $block_masters] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $block_masters \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers [list $pin_layers $top_layer]
}

# RAM MACROS
# A macro grid that no instance uses is not built, and connecting to it is an error, so
# the grids are only defined in a unit with RAM macros.
set ram_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock] && [string match fake* [[$inst getMaster] getName]]} {
    incr ram_count
  }
}
if {$ram_count > 0} {
  define_pdn_grid -name {rams_r0} -voltage_domains {CORE} -macro \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {rams_r0} -layers {M4 M5}
  define_pdn_grid -name {rams_r90} -voltage_domains {CORE} -macro \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid {rams_r90} -layers {M4 M5}
}
