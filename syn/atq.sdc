# ============================================================================
# atq.sdc : switch clock and port timing
# ============================================================================

# ----------------------------------------------------------------------------
# Clock, 80 MHz
# ----------------------------------------------------------------------------
set period           12.50
set hold_uncertainty 0.10

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# A path between two units is split three ways. The sending unit reaches its
# output port by 2.0 ns, the wire of the level above takes 0.5 ns, and the
# receiving unit sees its input at 2.5 ns and keeps the rest of the period.
# Each unit's own run checks its side of the split, so two units that pass
# alone also pass together. For hold, a sender keeps its output stable until
# 0.3 ns after the clock, which is the earliest arrival every receiver
# assumes, so the output minimum is that arrival less the hold uncertainty.
set send_budget  2.00
set wire_budget  0.50
set hold_arrival 0.30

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

set_input_delay  -clock clk -reference_pin $reference -max [expr {$send_budget + $wire_budget}] \
  $input_ports
set_input_delay  -clock clk -reference_pin $reference -min $hold_arrival $input_ports
set_output_delay -clock clk -reference_pin $reference -max [expr {$period - $send_budget}] \
  $output_ports
set_output_delay -clock clk -reference_pin $reference -min [expr {$hold_uncertainty - $hold_arrival}] \
  $output_ports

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
