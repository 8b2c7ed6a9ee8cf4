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

set report $::env(ATQ_REPORT)
set file [open $report w]
puts $file "==== assembled"
close $file
report_checks -path_delay max -group_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -format full \
  -digits 3 >> $report
report_checks -path_delay min -group_path_count 1 -format end >> $report

# ATQ_MODEL writes the assembled unit as a Liberty cell, for a unit of
# syn/unit_timing.sh that is timed from the models of its own modules
if {[info exists ::env(ATQ_MODEL)] && $::env(ATQ_MODEL) ne ""} {
  write_timing_model -cell_name $::env(ATQ_MODEL_CELL) $::env(ATQ_MODEL)
}

# ----------------------------------------------------------------------------
# Reset release
# ----------------------------------------------------------------------------
# Every unit takes its reset from a register of its own in the reset
# synchronizer, and all of them are loaded from one stage, so this section
# holds the worst path of that stage's net. The reset ports of the units are
# not timed here, because each unit's run leaves its reset net out.
set reset_copies [get_cells -quiet u_rst_sync.g_copy*]
set file [open $report a]
puts $file "\n==== reset"
if {[llength $reset_copies] == 0} {
  puts $file "no reset copies in the netlist"
}
close $file
if {[llength $reset_copies] > 0} {
  report_checks -path_delay max -to $reset_copies -group_path_count 1 -fields {fanout} \
    -format full -digits 3 >> $report
}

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
