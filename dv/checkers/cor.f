dv/checkers/prs_cor_chk.sv
