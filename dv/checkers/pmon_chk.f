dv/checkers/atq_pmon_chk.sv
