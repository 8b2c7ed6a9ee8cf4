dv/checkers/atq_twin_chk.sv
