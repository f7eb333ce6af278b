dv/checkers/prs_tbl_chk.sv
dv/checkers/prs_tbl_bound_chk.sv
