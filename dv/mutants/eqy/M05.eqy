[gold]
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/tbl/prs_tbl_entries.v {gold}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[gate]
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/tbl/prs_tbl_entries.v {gate}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[match *]
gold-nomatch prs_tbl_done_s4
gate-nomatch prs_tbl_done_s4
gold-nomatch prs_tbl_left_s4
gate-nomatch prs_tbl_left_s4
gold-nomatch prs_tbl_group_valid_s4
gate-nomatch prs_tbl_group_valid_s4
gold-nomatch prs_tbl_group_last_s4
gate-nomatch prs_tbl_group_last_s4

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
apply prs_tbl.prs_tbl_done_s5
apply prs_tbl.prs_tbl_valid_s5
apply prs_tbl.prs_tbl_free_s5
apply prs_tbl.prs_tbl_left_s4
apply prs_tbl.prs_tbl_lane_s4
apply prs_tbl.prs_tbl_chunk_s4
