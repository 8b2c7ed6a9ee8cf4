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

# ----------------------------------------------------------------------------
# Interfaces with a late sender
# ----------------------------------------------------------------------------
# These outputs come from a RAM macro or from an input of the same cycle, so
# they cannot meet the sender budget. Each row states when the sender drives
# the port, in ns after the clock. The receiver sees it one wire budget
# later, and both ends are checked against the row in their own runs. An
# empty receiver is a port of the switch.
set late_interfaces {
  atq_egs   {rsq_credit_ready}                   atq_rsq   {rsq_credit_ready}                   6.0
  atq_egs   {credit_valid}                       atq_rsv   {credit_valid}                       6.0
  atq_egs   {rasm_credit_ready}                  atq_rasm  {rasm_credit_ready}                  6.0
  atq_egs   {sel_valid beat_ready}               atq_rasm  {sel_valid beat_ready}               4.5
  atq_egs   {egr_flush_idle}                     atq_flush {egr_flush_idle}                     4.5
  atq_rasm  {beat_data beat_keep beat_err beat_last beat_cell_end beat_src beat_class}
                                                 atq_egs   {beat_data beat_keep beat_err beat_last beat_cell_end beat_src beat_class}
                                                                                                7.5
  atq_rasm  {sel_ready beat_valid}               atq_egs   {sel_ready beat_valid}               4.5
  atq_rsq   {rel_valid gap_valid}                atq_rasm  {rel_valid gap_valid}                4.5
  atq_rsq   {rsq_credit_valid}                   atq_egs   {rsq_credit_valid}                   4.5
  atq_rsq   {rel_first rel_last rel_index rel_bytes rel_pkt_len}
                                                 atq_rasm  {rel_first rel_last rel_index rel_bytes rel_pkt_len}
                                                                                                8.5
  atq_flush {flush_restore_early}                atq_rsv   {flush_restore_early}                8.0
  atq_flush {flush_restore_early}                atq_rsq   {flush_restore_early}                8.0
  atq_csr   {flush_req}                          atq_flush {flush_req}                          7.5
  atq_csr   {s_apb_pready s_apb_pslverr}         {}        {}                                   4.0
  atq_ing   {s_axis_tready}                      {}        {}                                   6.5
  atq_dc    {tw_take_valid}                      atq_twin  {tw_take_valid}                      7.5
  atq_dc    {tw_take_dest tw_take_seq}           atq_twin  {tw_take_dest tw_take_seq}           8.5
  atq_dc    {tw_query_pair}                      atq_twin  {tw_query_pair}                      7.0
  atq_dc    {tw_sent_valid tw_sent_second}       atq_twin  {tw_sent_valid tw_sent_second}       5.0
  atq_dc    {fetch_valid fetch_mode}             atq_ing   {fetch_valid fetch_mode}             8.0
  atq_dc    {fetch_voq}                          atq_ing   {fetch_voq}                          5.0
  atq_dc    {sched_pop}                          atq_rsv   {sched_pop}                          8.0
  atq_dc    {m_p0_valid m_p1_valid}              atq_plane {s_valid}                            5.0
  atq_twin  {tw_query_passed tw_query_failed}    atq_dc    {tw_query_passed tw_query_failed}    9.5
  atq_twin  {tw_free_pair}                       atq_dc    {tw_free_pair}                       3.0
  atq_plane {plane_empty}                        atq_pmon  {plane_empty}                        7.0
  atq_plane {plane_empty}                        atq_csr   {plane_empty}                        7.0
  atq_plane {tw_offer_paired tw_offer_id}        atq_twin  {p0_tw_offer_paired p0_tw_offer_id p1_tw_offer_paired p1_tw_offer_id}
                                                                                                6.5
  atq_plane {tw_move_valid tw_move_id}           atq_twin  {p0_tw_move_valid p0_tw_move_id p1_tw_move_valid p1_tw_move_id}
                                                                                                3.5
  atq_plane {m_data m_sb}                        atq_pmon  {s_p0_data s_p0_sb s_p1_data s_p1_sb} 3.0
  atq_plane {m_data m_sb}                        atq_rsq   {s_p0_data s_p0_sb s_p1_data s_p1_sb} 3.0
}

proc atq_ports { names } {
  set ports {}
  foreach name $names {
    set ports [concat $ports [get_ports -quiet $name] [get_ports -quiet "$name\\\[*\\\]"]]
  }
  return $ports
}

set design ""
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
foreach {sender outputs receiver inputs ready} $late_interfaces {
  if {$design eq $sender} {
    set_output_delay -clock clk -reference_pin $reference -max [expr {$period - $ready}] \
      [atq_ports $outputs]
  }
  if {$design eq $receiver} {
    set_input_delay -clock clk -reference_pin $reference -max [expr {$ready + $wire_budget}] \
      [atq_ports $inputs]
  }
}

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
