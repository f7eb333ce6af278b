rtl/wf/prs_wf_issue.v
rtl/wf/prs_wf_rob.v
rtl/wf/prs_wf_out.v
rtl/wf/prs_wf.v
