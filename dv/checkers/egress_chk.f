dv/checkers/atq_rasm_chk.sv
dv/checkers/atq_egs_chk.sv
