dv/checkers/atq_rsq_chk.sv
dv/checkers/atq_formal_rsq_chk.sv
