# global connections
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell grid
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# macro grid: Metal5 stripes over the macros join their Metal4 supply pins
# to the TopMetal1 stripes
set macro_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macro_masters [[$inst getMaster] getName]
  }
}
if {[llength $macro_masters] > 0} {
  define_pdn_grid -name {sram_grid} -voltage_domains {CORE} -macro \
    -cells [lsort -unique $macro_masters] -halo {2.0 2.0 2.0 2.0}
  add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.810} -pitch {18.0} \
    -offset {5.0} -spacing {6.0} -nets {VDD VSS}
  add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
}
