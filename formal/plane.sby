[tasks]
count
route

[options]
count: mode prove
count: depth 2
route: mode prove
route: depth 1

[engines]
smtbmc yices

[script]
count: read_slang -G N_PORTS=4 -G PART=0 --top atq_plane_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_plane.v atq_plane_props.sv
route: read_slang -G N_PORTS=4 -G PART=1 --top atq_plane_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_plane.v atq_plane_props.sv
prep -top atq_plane_props
flatten
# The cell count holds for any route, contention count, pair flag, payload
# and sideband, so all of them are left free
count: cutpoint w:u_plane.g_stage*.g_element*.u_se.u_queue*.route_in w:u_plane.g_stage*.g_element*.u_se.g_out*.u_arb.offer_count
count: cutpoint w:u_plane.g_stage*.g_element*.u_se.u_queue*.paired_in
count: cutpoint w:u_plane.g_stage*.g_element*.u_se.u_queue*.m_data w:u_plane.g_stage*.g_element*.u_se.u_queue*.m_sb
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
