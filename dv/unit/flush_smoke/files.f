+incdir+rtl/include
-f rtl/common/common.f
rtl/csr/atq_flush.v
dv/checkers/atq_flush_chk.sv
dv/unit/flush_smoke/tb_flush_smoke.sv
