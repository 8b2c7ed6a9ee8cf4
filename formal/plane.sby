[tasks]
count
route

[options]
# The count is bounded at 20 cycles, the reset cycle and almost four slots
# after it, because its induction did not close in 10 minutes
count: mode bmc
count: depth 20
route: mode prove
route: depth 5

[engines]
smtbmc yices

[script]
count: read_slang -G N_PORTS=4 -G PART=0 --top atq_plane_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_plane.v atq_plane_props.sv
route: read_slang -G N_PORTS=4 -G PART=1 --top atq_plane_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_plane.v atq_plane_props.sv
prep -top atq_plane_props
flatten
# The cell count holds for any route and any contention count, so both
# are left free
count: cutpoint w:u_plane.g_stage*.g_element*.u_se.u_queue*.route_in w:u_plane.g_stage*.g_element*.u_se.g_out*.u_arb.offer_count
opt_clean
memory_map
opt -fast
setundef -anyseq

[files]
../rtl/include/atq_defs.vh
../rtl/common/atq_secded_enc.v
../rtl/common/atq_secded_dec.v
../rtl/common/atq_slot.v
../rtl/fabric/atq_se_queue.v
../rtl/fabric/atq_se_arb.v
../rtl/fabric/atq_se.v
../rtl/fabric/atq_plane.v
atq_plane_props.sv
