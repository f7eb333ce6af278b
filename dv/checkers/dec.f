dv/checkers/prs_dec_chk.sv
