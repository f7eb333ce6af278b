rtl/seq/prs_seq_slice.v
rtl/seq/prs_reg.v
rtl/seq/prs_seq_dport.v
rtl/seq/prs_seq_fetch.v
rtl/seq/prs_seq_check.v
rtl/seq/prs_seq_job.v
rtl/seq/prs_seq_issue.v
rtl/seq/prs_seq_tile_calc.v
rtl/seq/prs_seq_tiler.v
rtl/seq/prs_seq_done.v
rtl/seq/prs_seq.v
