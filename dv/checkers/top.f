dv/checkers/prs_lut_fresh_chk.sv
dv/checkers/prs_top_chk.sv
dv/checkers/prs_top_bound_chk.sv
dv/checkers/prs_top_cov.sv
