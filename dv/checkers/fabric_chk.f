dv/checkers/atq_se_chk.sv
dv/checkers/atq_se_wait_chk.sv
dv/checkers/atq_plane_chk.sv
dv/checkers/atq_formal_se_chk.sv
dv/checkers/atq_formal_plane_chk.sv
