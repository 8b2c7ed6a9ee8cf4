+incdir+rtl/include
-f rtl/common/common.f
-f rtl/rsv/rsv.f
-f dv/checkers/rsv_chk.f
dv/unit/rsv_smoke/rsv_smoke_env.sv
dv/unit/rsv_smoke/tb_rsv_smoke.sv
