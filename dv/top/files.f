-f rtl/atq.f
-f dv/checkers/atq_chk.f
+incdir+dv/model
+incdir+dv/bfm
+incdir+dv/top
dv/model/atq_ref_pkg.sv
dv/bfm/atq_axis_if.sv
dv/bfm/atq_apb_if.sv
dv/bfm/atq_bfm_pkg.sv
dv/top/atq_tb_pkg.sv
dv/top/atq_tb_probes.sv
dv/top/atq_tb_cover.sv
dv/top/atq_tb_latency.sv
dv/top/atq_tb_share_probe.sv
dv/top/tb_top.sv
dv/model/atq_ref.c
