[tasks]
order
reach

[options]
# Bounded at 20 cycles, the reset cycle and almost four slots after it
order: mode bmc
order: depth 20
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -G N_PORTS=4 --top atq_rsq_props atq_slot.v atq_fifo.v atq_rr_arb.v atq_ram_2p.v atq_ram_sp.v atq_secded_enc.v atq_secded_dec.v atq_rsq_arrive.v atq_rsq_first.v atq_rsq_flow.v atq_rsq_pick.v atq_rsq_out.v atq_rsq_buf.v atq_rsq_free.v atq_rsq.v atq_rsq_props.sv
prep -top atq_rsq_props
flatten
# The cell contents past the header and the packet fields play no part in
# the order, so the cell RAM and the field RAM are cut out
cutpoint w:u_rsq.u_buf.ram_rdata w:u_rsq.u_out.info_rdata
opt_clean
memory_map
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
