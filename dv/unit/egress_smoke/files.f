+incdir+rtl/include
-f rtl/common/common.f
-f rtl/egress/egress.f
-f dv/checkers/egress_chk.f
dv/unit/egress_smoke/tb_egress_smoke.sv
