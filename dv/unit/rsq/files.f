-f rtl/common/common.f
-f rtl/rsq/rsq.f
-f dv/checkers/rsq_chk.f
+incdir+dv/unit/rsq
dv/unit/rsq/tb_rsq.sv
