dv/checkers/prs_wf_chk.sv
dv/checkers/prs_wf_rob_chk.sv
dv/checkers/prs_wf_out_chk.sv
