[gold]
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/tbl/prs_tbl_entries.v {gold}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[gate]
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/tbl/prs_tbl_entries.v {gate}/rtl/tbl/prs_tbl.v
prep -top prs_tbl
memory_map

[match *]
gold-nomatch prs_tbl_cmd_last_token
gate-nomatch prs_tbl_cmd_last_token
gold-nomatch prs_tbl_cmd_full
gate-nomatch prs_tbl_cmd_full
gold-nomatch prs_tbl_cmd_load
gate-nomatch prs_tbl_cmd_load
gold-nomatch prs_tbl_cmd_full_next
gate-nomatch prs_tbl_cmd_full_next

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
apply prs_tbl.prs_tbl_last_token_s0
apply prs_tbl.prs_tbl_cmd_full_next
apply prs_tbl.prs_tbl_tc_ready
apply prs_tbl.prs_tbl_chunk_s0
apply prs_tbl.prs_tbl_quarter_s0
apply prs_tbl.prs_tbl_pass_addr_s0
apply prs_tbl.prs_tbl_token_s0
apply prs_tbl.prs_tbl_token_offset_s0
