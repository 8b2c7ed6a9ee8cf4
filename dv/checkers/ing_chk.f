dv/checkers/atq_ing_chk.sv
