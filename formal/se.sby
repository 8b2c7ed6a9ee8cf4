[tasks]
inner
last

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
inner: read_slang -G LAST=0 --top atq_se_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_se_props.sv
last: read_slang -G LAST=1 --top atq_se_props atq_secded_enc.v atq_secded_dec.v atq_slot.v atq_se_queue.v atq_se_arb.v atq_se.v atq_se_props.sv
prep -top atq_se_props
flatten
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
atq_se_props.sv
