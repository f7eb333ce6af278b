`verilator_config

// Build D leaves the correction streams and the token sums unconnected, because
// the correction unit exists only in build R.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_seq_tc_cor*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_dec_of_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_dec_rs_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_act_tsum*"

// Build D also leaves the table builder's slice values, which it ties to zero,
// and the array's correction ready, which it ties high, without a reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_tbl_qs_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/prs_top.v" -match "*prs_lut_cv_ready*"

// The AXI4-Lite protection inputs carry no meaning for these registers.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*s_axil_*prot*"

// The synchronizer's last stage is the asynchronous reset of the whole block,
// and it is itself clocked from the stage before it.
lint_off -rule SYNCASYNCNET -file "*rtl/common/prs_sync_rst.v"

// The clock gate's simulation model is the transparent-low latch of the
// library cell, which the flow maps to that cell.
lint_off -rule LATCH -file "*rtl/common/prs_clk_gate.v"
