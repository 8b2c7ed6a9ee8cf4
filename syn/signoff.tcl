# ============================================================================
# signoff.tcl : routed timing at the slow and fast corners
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/atq_signoff.rpt w]
puts $report "routed [design_is_routed]"

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $delay]]
    puts $report [format "%s %s %.3f" $corner $check $slack]
  }
}
close $report

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
set paths $::env(REPORTS_DIR)/atq_signoff_paths.rpt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set file [open $paths a]
    puts $file "\n==== $corner $delay"
    close $file
    report_checks -path_delay $delay -scenes $corner -format full -digits 3 >> $paths
  }
}
