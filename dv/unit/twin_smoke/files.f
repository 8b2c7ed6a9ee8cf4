+incdir+rtl/include
-f rtl/common/common.f
-f rtl/twin/twin.f
-f dv/checkers/twin_chk.f
dv/unit/twin_smoke/tb_twin_smoke.sv
