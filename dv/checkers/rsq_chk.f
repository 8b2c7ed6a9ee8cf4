dv/checkers/atq_rsq_chk.sv
