rtl/dq/prs_dq_pipe.v
rtl/dq/prs_dq_fmul.v
rtl/dq/prs_dq_imul.v
rtl/dq/prs_dq_wadd.v
rtl/dq/prs_dq_narrow.v
rtl/dq/prs_dq_bf16.v
rtl/dq/prs_dq_ascale.v
rtl/dq/prs_dq_scale.v
rtl/dq/prs_dq_bq.v
rtl/dq/prs_dq_issue.v
rtl/dq/prs_dq_chain.v
rtl/dq/prs_dq_fp.v
rtl/dq/prs_dq_obuf.v
rtl/dq/prs_dq_write.v
rtl/dq/prs_dq.v
