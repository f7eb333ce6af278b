dv/checkers/prs_dq_chk.sv
