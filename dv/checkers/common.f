dv/checkers/prs_fifo_chk.sv
