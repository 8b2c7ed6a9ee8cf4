+incdir+rtl/include
-f rtl/common/common.f
-f rtl/fabric/fabric.f
-f rtl/twin/twin.f
-f dv/checkers/fabric_chk.f
dv/unit/plane_smoke/plane_smoke_env.sv
dv/unit/plane_smoke/se_stress_env.sv
dv/unit/plane_smoke/twin_pair_env.sv
dv/unit/plane_smoke/tb_plane_smoke.sv
