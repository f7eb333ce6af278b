dv/checkers/prs_fifo_chk.sv
dv/checkers/prs_gated_fifo_chk.sv
