# ============================================================================
# pdn.tcl : standard cell grid and SRAM macro grid
# ============================================================================
source $::env(PLATFORM_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------
# The macros bring VDD!, VDDARRAY! and VSS! out on Metal4, so Metal5 stripes
# across each macro join them to the TopMetal1 grid above. The grid names
# the macro masters, because define_pdn_grid escapes the brackets of
# generate-block instance names and then finds no such instance.
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [lsearch -exact $macros [$master getName]] < 0} {
    lappend macros [$master getName]
  }
}

if {[llength $macros] > 0} {
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
  add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
  global_connect

  define_pdn_grid -macro -name {sram} -voltage_domains {CORE} \
    -cells $macros -halo {2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.810} -pitch {11.240} \
    -offset {5.620}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
