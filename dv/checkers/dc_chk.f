dv/checkers/atq_dc_chk.sv
