dv/checkers/prs_dq_chk.sv
dv/checkers/prs_dq_bound_chk.sv
dv/checkers/prs_dq_wadd_chk.sv
