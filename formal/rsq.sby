[tasks]
order
place
reach
gap
expiry

[options]
# Bounded at 20 cycles, the reset cycle and almost four slots after it
order: mode bmc
order: depth 20
place: mode prove
place: depth 1
reach: mode cover
reach: depth 20
gap: mode prove
gap: depth 4
expiry: mode prove
expiry: depth 24

[engines]
order: smtbmc bitwuzla
place: smtbmc bitwuzla
reach: smtbmc bitwuzla
gap: smtbmc bitwuzla
expiry: smtbmc yices

[script]
order: read_slang -G N_PORTS=4 -G PART=0 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
place: read_slang -G N_PORTS=4 -G PART=1 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
reach: read_slang -G N_PORTS=4 -G PART=0 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
gap: read_slang -G N_PORTS=4 -G PART=2 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
expiry: read_slang -G N_PORTS=4 -G PART=3 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
prep -top atq_rsq_props
flatten
# The cell contents past the header and the packet fields play no part in
# the order, so the cell RAM and the field RAM are cut out
cutpoint w:u_rsq.u_buf.ram_rdata w:u_rsq.u_out.info_rdata
opt_clean
memory_map
# A gap sent alone releases no cell, so the order proof leaves the
# known-loss counts free
order: cutpoint w:u_rsq.u_flow.known_reg*
# A place is freed only through the release pipeline or a flush, whatever
# the expected numbers, gap timers, lost counts, ready flags and forced-gap
# target, so the place proof leaves all of them free
place: cutpoint w:u_rsq.u_flow.exp_reg* w:u_rsq.u_flow.timer_reg* w:u_rsq.u_flow.lost_reg* w:u_rsq.u_flow.start_reg*
place: cutpoint w:u_rsq.u_flow.ready_reg w:u_rsq.u_flow.gap_next_reg w:u_rsq.u_flow.force_target_reg
place: cutpoint w:u_rsq.u_flow.step_exp_reg w:u_rsq.u_flow.step_more_reg
# A timer leaves T_RUN only by an expiry, a stop or a wait, and every entry
# into T_RUN writes the start slot, whatever the other flow state and the
# events from the rest of the unit. The expiry proof therefore leaves every
# register of the flow tables free but the timers, start slots, slot turn
# and scan.
expiry: cutpoint w:u_rsq.u_flow.*_reg* w:u_rsq.u_flow.timer_reg* %d w:u_rsq.u_flow.start_reg* %d w:u_rsq.u_flow.scan_sel_reg %d w:u_rsq.u_flow.start_turn_reg %d w:u_rsq.u_flow.slot_*_reg %d
expiry: cutpoint w:u_rsq.u_flow.flush_* w:u_rsq.u_flow.gap_arm_all_in w:u_rsq.u_flow.lookup_* w:u_rsq.u_flow.arr_good
expiry: cutpoint w:u_rsq.u_flow.arr_stale w:u_rsq.u_flow.fail_* w:u_rsq.u_flow.pick_*
opt_clean
opt -fast
setundef -anyseq

[files]
../rtl/include/atq_defs.vh
../rtl/common/atq_slot.v
../rtl/common/atq_fifo.v
../rtl/common/atq_rr_arb.v
../rtl/common/atq_ram_2p.v
../rtl/common/atq_ram_sp.v
../rtl/common/atq_secded_enc.v
../rtl/common/atq_secded_dec.v
../rtl/rsq/atq_rsq_arrive.v
../rtl/rsq/atq_rsq_first.v
../rtl/rsq/atq_rsq_flow.v
../rtl/rsq/atq_rsq_pick.v
../rtl/rsq/atq_rsq_out.v
../rtl/rsq/atq_rsq_buf.v
../rtl/rsq/atq_rsq_free.v
../rtl/rsq/atq_rsq.v
atq_rsq_props.sv
