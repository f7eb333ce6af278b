dv/checkers/prs_cor_chk.sv
dv/checkers/prs_cor_bound_chk.sv
