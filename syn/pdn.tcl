# ============================================================================
# pdn.tcl : standard cell grid and SRAM macro grid
# ============================================================================

# ----------------------------------------------------------------------------
# Standard cell grid
# ----------------------------------------------------------------------------
# The platform grid, except that the Metal1 rails end at the core edge. Rails
# run out to the core ring put a via stack from Metal1 to TopMetal1 at every
# rail end, and detailed routing could not clear the Metal3 spacing
# violations between those stacks and the pin wires that cross the ring. The
# rails are joined by the TopMetal1 stripes instead.
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1}    -width {0.44}  -pitch {7.56} -offset {0} \
  -followpins
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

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
