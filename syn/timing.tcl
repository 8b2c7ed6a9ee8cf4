# ============================================================================
# timing.tcl : slow-corner setup report after the floorplan step
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl

# The largest units start from the synthesized netlist with a bare core
# area, because the flow's floorplan step did not end on them in an hour.
# ATQ_MODULE times one kept module of the netlist alone, with the port
# budgets of the SDC on its own ports. ATQ_NETLIST can name a netlist of the
# results folder that holds the module under a plain name.
set bare [expr {[info exists ::env(ATQ_FROM_SYNTH)] && $::env(ATQ_FROM_SYNTH)}]
set report $::env(REPORTS_DIR)/atq_timing.rpt
if {[info exists ::env(ATQ_MODULE)] && $::env(ATQ_MODULE) ne ""} {
  set ::env(DESIGN_NAME) $::env(ATQ_MODULE)
  set report $::env(REPORTS_DIR)/$::env(ATQ_REPORT)
  set netlist 1_2_yosys.v
  if {[info exists ::env(ATQ_NETLIST)] && $::env(ATQ_NETLIST) ne ""} {
    set netlist $::env(ATQ_NETLIST)
  }
  load_design $netlist 1_2_yosys.sdc
  set bare 1
} elseif {$bare} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 2_1_floorplan.odb 2_1_floorplan.sdc
}

if {$bare} {
  initialize_floorplan -utilization $::env(CORE_UTILIZATION) \
    -aspect_ratio 1 -core_space 10 -site $::env(PLACE_SITE)
  if {[file exists $::env(PLATFORM_DIR)/make_tracks.tcl]} {
    source $::env(PLATFORM_DIR)/make_tracks.tcl
  } else {
    make_tracks
  }
  set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)

  # Tie cells and ABC buffers as the floorplan step leaves them. Yosys maps
  # every constant to one tie cell, and repair_design did not end on a
  # plane in 35 minutes with such nets left in.
  foreach tie [list $::env(TIELO_CELL_AND_PORT) $::env(TIEHI_CELL_AND_PORT)] {
    set tie_cell [lindex [get_lib_cell [lindex $tie 0]] 0]
    set tie_library [get_name [get_property $tie_cell library]]
    repair_tie_fanout -separation $::env(TIE_SEPARATION) \
      $tie_library/[lindex $tie 0]/[lindex $tie 1]
  }
  remove_buffers
}

proc report_slow { report title } {
  set file [open $report a]
  puts $file "\n==== $title"
  close $file
  report_checks -path_delay max -scenes slow -group_path_count 1 \
    -format end >> $report
  report_checks -path_delay max -scenes slow -group_path_count 20 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack \
    -fields {fanout} -format full -digits 3 >> $report
}

# ----------------------------------------------------------------------------
# Netlist as the floorplan step leaves it
# ----------------------------------------------------------------------------
close [open $report w]
report_slow $report "floorplan"

# ----------------------------------------------------------------------------
# Estimate with buffered nets and ideal wires
# ----------------------------------------------------------------------------
# Before placement every net keeps its synthesized fanout, so a slot phase
# decode or the reset port driving thousands of pins hides the logic depth.
# Every cell is put at the core centre, which makes wires ideal, and the
# ports and nets are then buffered as the placement step would buffer them.
# Nothing is written back to the database.
set block [ord::get_db_block]
set core [$block getCoreArea]
set centre_x [expr {([$core xMin] + [$core xMax]) / 2}]
set centre_y [expr {([$core yMin] + [$core yMax]) / 2}]
foreach inst [$block getInsts] {
  $inst setLocation $centre_x $centre_y
  $inst setPlacementStatus PLACED
}

# The reset port is left out of this estimate alone, because the port buffer
# that buffer_ports puts on it is not repaired here. At the top level the
# port is driven by a reset register of its own, so it arrives within the
# input budget of the SDC, and the layout run of the unit buffers and times
# its reset tree from there. This estimate is not sign-off.
set reset_net [get_nets -quiet rst]
if {[llength $reset_net] > 0} {
  set_false_path -through $reset_net
}

buffer_ports
estimate_parasitics -placement
repair_design
estimate_parasitics -placement

report_slow $report "buffered"

# Failing paths from an input and from a register to an output, one per
# endpoint, the worst register-to-output paths in full and the worst path
# between registers, so that the unit's side of every port budget can be
# read off apart from its internal paths
set ports_report [file rootname $report]_ports.rpt
close [open $ports_report w]
proc ports_section { report title } {
  set file [open $report a]
  puts $file "==== $title"
  close $file
}
set options {-path_delay max -scenes slow -endpoint_path_count 1 -unique_paths_to_endpoint}
ports_section $ports_report "inputs"
report_checks {*}$options -from [all_inputs -no_clocks] -group_path_count 5000 -slack_max 0 \
  -format summary >> $ports_report
ports_section $ports_report "register to output"
report_checks {*}$options -from [all_registers] -to [all_outputs] -group_path_count 5000 \
  -slack_max 0 -format summary >> $ports_report
report_checks {*}$options -from [all_registers] -to [all_outputs] -group_path_count 20 \
  -slack_max 0 -fields {fanout} -format full -digits 3 >> $ports_report
ports_section $ports_report "register to register"
report_checks {*}$options -from [all_registers] -to [all_registers] -group_path_count 1 \
  -fields {fanout} -format full -digits 3 >> $ports_report

# ----------------------------------------------------------------------------
# Timing model
# ----------------------------------------------------------------------------
# ATQ_MODEL writes the buffered module as a Liberty cell, so that the top
# level can be timed with every unit in its place (syn/assemble.tcl).
if {[info exists ::env(ATQ_MODEL)] && $::env(ATQ_MODEL) ne ""} {
  write_timing_model -scene slow -cell_name $::env(ATQ_MODEL_CELL) $::env(ATQ_MODEL)
}
