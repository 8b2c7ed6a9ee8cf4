+incdir+rtl/include
+incdir+dv/model
+incdir+dv/bfm
+incdir+dv/top
dv/model/atq_ref_pkg.sv
dv/bfm/atq_axis_if.sv
dv/bfm/atq_apb_if.sv
dv/bfm/atq_bfm_pkg.sv
dv/top/atq_tb_pkg.sv
dv/top/atq_tb_cover.sv
dv/gate/atq_tb_latency.sv
dv/top/tb_top.sv
dv/model/atq_ref.c
