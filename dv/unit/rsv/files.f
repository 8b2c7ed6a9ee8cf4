+incdir+rtl/include
+incdir+dv/unit/rsv
-f rtl/common/common.f
-f rtl/rsv/rsv.f
-f dv/checkers/rsv_chk.f
dv/model/atq_ref.c
dv/model/atq_ref_pkg.sv
dv/unit/rsv/rsv_env.sv
dv/unit/rsv/tb_rsv.sv
