+incdir+rtl/include
+incdir+dv/bfm
-f rtl/common/common.f
rtl/csr/atq_csr_port.v
rtl/csr/atq_csr_cnt.v
rtl/csr/atq_csr.v
dv/checkers/atq_csr_chk.sv
dv/checkers/atq_csr_cnt_chk.sv
dv/bfm/atq_axis_if.sv
dv/bfm/atq_apb_if.sv
dv/bfm/atq_bfm_pkg.sv
dv/unit/csr/tb_csr.sv
