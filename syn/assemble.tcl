# ============================================================================
# assemble.tcl : top-level timing with the unit models in place
# ============================================================================
# Run by OpenSTA from syn/unit_timing.sh. Each unit is a Liberty cell
# written by timing.tcl after its own buffering estimate, so the paths that
# cross unit boundaries are timed through both units. The top-level nets keep
# their synthesized fanout and ideal wires.
foreach library $::env(ATQ_LIBS) {
  read_liberty $library
}
read_verilog $::env(ATQ_TOP_NETLIST)
link_design $::env(ATQ_TOP)
read_sdc $::env(ATQ_SDC)

# The synchronized reset is left out, as in timing.tcl
set reset_net [get_nets -quiet rst]
if {[llength $reset_net] > 0} {
  set_false_path -through $reset_net
}

set report $::env(ATQ_REPORT)
set file [open $report w]
puts $file "==== assembled"
close $file
report_checks -path_delay max -group_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -format full \
  -digits 3 >> $report
report_checks -path_delay min -group_path_count 1 -format end >> $report

# ----------------------------------------------------------------------------
# Paths inside the top level
# ----------------------------------------------------------------------------
# The port budgets are taken out, so that this section holds the paths from
# a register to a register of the assembled design alone.
set_false_path -from [all_inputs]
set_false_path -to [all_outputs]
set file [open $report a]
puts $file "\n==== internal"
close $file
report_checks -path_delay max -group_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -format full \
  -digits 3 >> $report
