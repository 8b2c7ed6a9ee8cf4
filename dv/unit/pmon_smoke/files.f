+incdir+rtl/include
-f rtl/common/common.f
-f rtl/pmon/pmon.f
-f dv/checkers/pmon_chk.f
dv/unit/pmon_smoke/tb_pmon_smoke.sv
