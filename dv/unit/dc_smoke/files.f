+incdir+rtl/include
-f rtl/common/common.f
-f rtl/dc/dc.f
-f dv/checkers/dc_chk.f
dv/unit/dc_smoke/tb_dc_smoke.sv
