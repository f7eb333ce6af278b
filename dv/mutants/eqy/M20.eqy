[gold]
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/tbl/prs_tbl_entries.v {gold}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[gate]
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/tbl/prs_tbl_entries.v {gate}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[match *]
gold-nomatch prs_tbl_chunk_s0
gate-nomatch prs_tbl_chunk_s0
gold-nomatch prs_tbl_active_s0
gate-nomatch prs_tbl_active_s0
gold-nomatch prs_tbl_slice_chunk_s0
gate-nomatch prs_tbl_slice_chunk_s0
gold-nomatch prs_tbl_chunk_addr_s0
gate-nomatch prs_tbl_chunk_addr_s0
gold-nomatch prs_tbl_remain_s0
gate-nomatch prs_tbl_remain_s0
gold-nomatch prs_tbl_read_s0
gate-nomatch prs_tbl_read_s0
gold-nomatch prs_tbl_full_s0
gate-nomatch prs_tbl_full_s0
gold-nomatch prs_tbl_count_s0
gate-nomatch prs_tbl_count_s0
gold-nomatch prs_tbl_pass_first_s0
gate-nomatch prs_tbl_pass_first_s0
gold-nomatch prs_tbl_pass_end_s0
gate-nomatch prs_tbl_pass_end_s0
gold-nomatch prs_tbl_token_end_s0
gate-nomatch prs_tbl_token_end_s0
gold-nomatch prs_tbl_tile_end_s0
gate-nomatch prs_tbl_tile_end_s0
gold-nomatch prs_tbl_cmd_load
gate-nomatch prs_tbl_cmd_load
gold-nomatch prs_tbl_issue_s0
gate-nomatch prs_tbl_issue_s0
gold-nomatch prs_tbl_take_s0
gate-nomatch prs_tbl_take_s0

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
