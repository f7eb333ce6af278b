dv/checkers/prs_tbl_chk.sv
