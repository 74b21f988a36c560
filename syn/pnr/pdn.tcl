# =============================================================================
# pdn.tcl : power grid of the standard cells and the SRAM macros
# =============================================================================

# The platform grid serves the standard cells unchanged.
source $::env(PLATFORM_DIR)/pdn.tcl

# SRAM supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# SRAM grid
set sram_masters {}
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock] && [lsearch -exact $sram_masters [$master getName]] < 0} {
    lappend sram_masters [$master getName]
  }
}

# The macros bring their supplies out as Metal4 bars. Horizontal Metal5
# straps across each macro join them to the TopMetal1 stripes above.
if {[llength $sram_masters] > 0} {
  define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -cells $sram_masters \
    -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.8} -pitch {20.16} -offset {5.04}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
