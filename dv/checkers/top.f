dv/checkers/prs_lut_fresh_chk.sv
