rtl/top/prs_top.v
