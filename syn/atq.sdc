# ============================================================================
# atq.sdc : switch clock and port timing
# ============================================================================

# ----------------------------------------------------------------------------
# Clock, 80 MHz
# ----------------------------------------------------------------------------
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every unit port is a register or a short path in its neighbour, so each side
# of a boundary gets a fifth of the period.
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

# The delays are counted from the clock at one register of the unit, not from
# the clock port, because the neighbour's registers sit at the end of the same
# clock tree. Counted from the port, every input met the whole insertion delay
# of the tree (1.2 to 1.6 ns at the slow corner) as a hold violation.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match RM_* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend clock_pins [get_full_name $pin]
  }
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

set_input_delay  -clock clk -reference_pin $reference -max 2.50 $input_ports
set_input_delay  -clock clk -reference_pin $reference -min 0.30 $input_ports
set_output_delay -clock clk -reference_pin $reference -max 2.50 $output_ports
set_output_delay -clock clk -reference_pin $reference -min 0.10 $output_ports

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.010 $output_ports

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n of the top level asserts asynchronously and is released through the
# two-flop synchronizer, so it has no timing relation to clk.
set reset_in [get_ports -quiet rst_n]
if {[llength $reset_in] > 0} {
  set_false_path -from $reset_in
}
