[gold]
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/dq/prs_dq_fmul.v {gold}/rtl/dq/prs_dq_bf16.v {gold}/dv/mutants/eqy/prs_dq_fmul_view.v
prep -top prs_dq_fmul_view
flatten

[gate]
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/dq/prs_dq_fmul.v {gate}/rtl/dq/prs_dq_bf16.v {gate}/dv/mutants/eqy/prs_dq_fmul_view.v
prep -top prs_dq_fmul_view
flatten

[match *]
gold-nomatch prod
gate-nomatch prod
gold-nomatch u_fmul.prod_s3
gate-nomatch u_fmul.prod_s3
gold-nomatch u_fmul.prod
gate-nomatch u_fmul.prod
gold-nomatch u_bf16.*
gate-nomatch u_bf16.*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900
