[gold]
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/act/prs_act_absmax.v {gold}/dv/mutants/eqy/prs_act_absmax_view.v
prep -top prs_act_absmax_view
flatten
memory_map

[gate]
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/act/prs_act_absmax.v {gate}/dv/mutants/eqy/prs_act_absmax_view.v
prep -top prs_act_absmax_view
flatten
memory_map

[match *]
gold-nomatch st_valid
gate-nomatch st_valid
gold-nomatch st_slot
gate-nomatch st_slot
gold-nomatch st_code
gate-nomatch st_code
gold-nomatch st_loc
gate-nomatch st_loc
gold-nomatch u_absmax.prs_act_st_valid
gate-nomatch u_absmax.prs_act_st_valid
gold-nomatch u_absmax.prs_act_st_slot
gate-nomatch u_absmax.prs_act_st_slot
gold-nomatch u_absmax.prs_act_st_code
gate-nomatch u_absmax.prs_act_st_code
gold-nomatch u_absmax.prs_act_st_loc
gate-nomatch u_absmax.prs_act_st_loc

[collect *]
group view_st_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
