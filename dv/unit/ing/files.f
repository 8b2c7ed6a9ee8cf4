-f rtl/common/common.f
-f rtl/ing/ing.f
-f dv/checkers/ing_chk.f
dv/unit/ing/ing_env.sv
dv/unit/ing/tb_ing.sv
