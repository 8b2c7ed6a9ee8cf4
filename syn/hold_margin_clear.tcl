# ============================================================================
# hold_margin_clear.tcl : macro hold report and margin removal after routing
# ============================================================================
source [file join [file dirname [info script]] macro_hold.tcl]

# The first line is timed with the repair margin, the second with the
# uncertainty of the SDC alone, as the routed design is signed off.
set summary $::env(REPORTS_DIR)/atq_macro_hold.rpt
set paths $::env(REPORTS_DIR)/atq_macro_hold_paths.rpt
atq_macro_hold_report global_route_margin $summary $paths
atq_macro_hold_margin off
atq_macro_hold_report global_route $summary $paths
