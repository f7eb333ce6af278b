dv/checkers/prs_act_chk.sv
dv/checkers/prs_act_fetch_chk.sv
dv/checkers/prs_act_qbuf_chk.sv
dv/checkers/prs_act_pack_chk.sv
dv/checkers/prs_act_rbuf_chk.sv
dv/checkers/prs_act_bound_chk.sv
