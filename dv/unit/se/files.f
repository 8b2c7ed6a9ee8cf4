+incdir+rtl/include
-f rtl/common/common.f
rtl/fabric/atq_se_queue.v
rtl/fabric/atq_se_arb.v
rtl/fabric/atq_se.v
dv/checkers/atq_se_chk.sv
dv/checkers/atq_se_wait_chk.sv
dv/checkers/atq_formal_se_chk.sv
dv/model/atq_ref.c
dv/model/atq_ref_pkg.sv
dv/unit/se/tb_se.sv
