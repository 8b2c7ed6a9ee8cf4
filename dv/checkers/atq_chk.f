+incdir+rtl/include
-f dv/checkers/ing_chk.f
-f dv/checkers/rsv_chk.f
-f dv/checkers/dc_chk.f
-f dv/checkers/pmon_chk.f
-f dv/checkers/fabric_chk.f
-f dv/checkers/twin_chk.f
-f dv/checkers/rsq_chk.f
-f dv/checkers/egress_chk.f
-f dv/checkers/csr_chk.f
-f dv/checkers/top_chk.f
