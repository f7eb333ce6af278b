dv/checkers/prs_fifo_chk.sv
dv/checkers/prs_gated_fifo_chk.sv
dv/checkers/prs_ram_sp_keep_chk.sv
dv/checkers/prs_entry_store_chk.sv
