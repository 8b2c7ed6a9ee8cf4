[tasks]
tables
credits_e0 credits
credits_e1 credits
credits_e2 credits
credits_e3 credits

[options]
tables: mode prove
tables: depth 2
credits: mode prove
credits: depth 1

[engines]
smtbmc yices

[script]
tables: read_slang -G N_PORTS=4 -G PART=0 --top atq_rsv_props atq_slot.v atq_rsv_pick.v atq_rsv_replica.v atq_rsv_sched.v atq_rsv_egress.v atq_rsv.v atq_rsv_props.sv
credits_e0: read_slang -G N_PORTS=4 -G PART=1 -G EGRESS=0 --top atq_rsv_props atq_slot.v atq_rsv_pick.v atq_rsv_replica.v atq_rsv_sched.v atq_rsv_egress.v atq_rsv.v atq_rsv_props.sv
credits_e1: read_slang -G N_PORTS=4 -G PART=1 -G EGRESS=1 --top atq_rsv_props atq_slot.v atq_rsv_pick.v atq_rsv_replica.v atq_rsv_sched.v atq_rsv_egress.v atq_rsv.v atq_rsv_props.sv
credits_e2: read_slang -G N_PORTS=4 -G PART=1 -G EGRESS=2 --top atq_rsv_props atq_slot.v atq_rsv_pick.v atq_rsv_replica.v atq_rsv_sched.v atq_rsv_egress.v atq_rsv.v atq_rsv_props.sv
credits_e3: read_slang -G N_PORTS=4 -G PART=1 -G EGRESS=3 --top atq_rsv_props atq_slot.v atq_rsv_pick.v atq_rsv_replica.v atq_rsv_sched.v atq_rsv_egress.v atq_rsv.v atq_rsv_props.sv
prep -top atq_rsv_props
flatten
# Each part leaves free the terms that the other part proves
tables: cutpoint w:u_rsv.egress_voq_ok w:u_rsv.g_ingress*.target_fill
# The moment a held quota increase applies does not change the credit balance,
# so the credit proofs leave it free. The bit-exact scheduler test checks it.
credits: cutpoint w:u_rsv.grant_valid_w w:u_rsv.grant_voq_w w:u_rsv.table_room w:u_rsv.g_egress*.u_egress.raise_allowed
opt_clean
setundef -anyseq

[files]
../rtl/include/atq_defs.vh
../rtl/common/atq_slot.v
../rtl/rsv/atq_rsv_pick.v
../rtl/rsv/atq_rsv_replica.v
../rtl/rsv/atq_rsv_sched.v
../rtl/rsv/atq_rsv_egress.v
../rtl/rsv/atq_rsv.v
atq_rsv_props.sv
