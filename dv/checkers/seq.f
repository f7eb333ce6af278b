dv/checkers/prs_seq_slice_chk.sv
dv/checkers/prs_seq_reg_chk.sv
dv/checkers/prs_seq_dport_chk.sv
dv/checkers/prs_seq_job_chk.sv
dv/checkers/prs_seq_tiler_chk.sv
dv/checkers/prs_seq_chk.sv
dv/checkers/prs_seq_recip_chk.sv
