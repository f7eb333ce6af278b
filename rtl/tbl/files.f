rtl/tbl/prs_tbl_entries.v
rtl/tbl/prs_tbl.v
