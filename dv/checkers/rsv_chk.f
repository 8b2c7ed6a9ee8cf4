dv/checkers/atq_rsv_chk.sv
dv/checkers/atq_rsv_egress_chk.sv
dv/checkers/atq_rsv_sched_chk.sv
dv/checkers/atq_formal_rsv_chk.sv
