# ============================================================================
# signoff.tcl : routed timing at the slow and fast corners
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl

# The routed design is timed against the shipped SDC, not against the SDC
# that the flow wrote for its own steps, so that a layout made under older
# constraints cannot pass on them. The report names the SDC by its checksum.
set shipped_sdc $::env(SDC_FILE)
file copy -force $shipped_sdc $::env(RESULTS_DIR)/atq_signoff.sdc
load_design 6_final.odb atq_signoff.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# A repeated sign-off replaces the routed lines and paths of the last one
set macro_summary $::env(REPORTS_DIR)/atq_macro_hold.rpt
if {[file exists $macro_summary]} {
  set file [open $macro_summary]
  set kept [lsearch -all -inline -not -glob [split [string trimright [read $file] \n] \n] "macro routed *"]
  close $file
  set file [open $macro_summary w]
  if {[llength $kept] > 0} {
    puts $file [join $kept \n]
  }
  close $file
}
set paths $::env(REPORTS_DIR)/atq_signoff_paths.rpt
file delete -force $paths

set report [open $::env(REPORTS_DIR)/atq_signoff.rpt w]
puts $report "routed [design_is_routed]"
puts $report "sdc [lindex [exec md5sum $shipped_sdc] 0]"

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

# ----------------------------------------------------------------------------
# SRAM macro hold
# ----------------------------------------------------------------------------
source [file join [file dirname [info script]] macro_hold.tcl]
atq_macro_hold_report routed $macro_summary $paths

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every data port must keep a minimum and a maximum delay. They are read from
# the SDC as the timer writes it back, because it offers no query for them.
write_sdc -no_timestamp $::env(RESULTS_DIR)/atq_signoff_written.sdc
set sdc [open $::env(RESULTS_DIR)/atq_signoff_written.sdc]
foreach line [split [read $sdc] \n] {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.+)\}\]$} $line \
    -> direction bound names]} {
    foreach name $names {
      set port_delay($direction,$bound,$name) 1
    }
  }
}
close $sdc

set missing 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach bound {min max} {
      if {![info exists port_delay($direction,$bound,$name)]} {
        incr missing
        puts "port $name has no $bound $direction delay"
      }
    }
  }
}
puts $report "ports [llength [all_inputs -no_clocks]] [llength [all_outputs]] missing_delays $missing"
close $report

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set file [open $paths a]
    puts $file "\n==== $corner $delay"
    close $file
    report_checks -path_delay $delay -scenes $corner -format full -digits 3 >> $paths
  }
}
