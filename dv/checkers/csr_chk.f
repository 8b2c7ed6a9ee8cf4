dv/checkers/atq_csr_chk.sv
dv/checkers/atq_csr_cnt_chk.sv
dv/checkers/atq_flush_chk.sv
