[gold]
read_verilog -sv -DPRS_ASAP7 -DPRS_FORMAL -I{gold}/rtl/include {gold}/dv/mutants/eqy/fakeram7_256x256.v {gold}/rtl/common/prs_gated_reg.v {gold}/rtl/common/prs_ram_sp.v {gold}/rtl/common/prs_ram_sp_keep.v {gold}/rtl/common/prs_entry_store.v {gold}/rtl/cor/prs_cor_meta.v
prep -top prs_cor_meta

[gate]
read_verilog -sv -DPRS_ASAP7 -DPRS_FORMAL -I{gate}/rtl/include {gate}/dv/mutants/eqy/fakeram7_256x256.v {gate}/rtl/common/prs_gated_reg.v {gate}/rtl/common/prs_ram_sp.v {gate}/rtl/common/prs_ram_sp_keep.v {gate}/rtl/common/prs_entry_store.v {gate}/rtl/cor/prs_cor_meta.v
prep -top prs_cor_meta

[match *]
gold-nomatch bank1_tag
gate-nomatch bank1_tag
gold-nomatch bank1_tag_valid
gate-nomatch bank1_tag_valid

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
