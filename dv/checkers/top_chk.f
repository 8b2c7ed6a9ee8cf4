dv/checkers/atq_top_chk.sv
