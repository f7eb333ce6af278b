dv/checkers/prs_lut_tilebuf_chk.sv
dv/checkers/prs_lut_ctrl_chk.sv
dv/checkers/prs_lut_acc_chk.sv
dv/checkers/prs_lut_cv_chk.sv
dv/checkers/prs_lut_bound_chk.sv
dv/checkers/prs_lut_tables_chk.sv
