[gold]
read_verilog -sv -DPRS_ASAP7 -I{gold}/rtl/include {gold}/dv/mutants/eqy/fakeram7_256x256.v {gold}/rtl/common/prs_ram_sp.v {gold}/rtl/lut/prs_lut_fix_add.v {gold}/rtl/lut/prs_lut_acc.v
prep -top prs_lut_acc

[gate]
read_verilog -sv -DPRS_ASAP7 -I{gate}/rtl/include {gate}/dv/mutants/eqy/fakeram7_256x256.v {gate}/rtl/common/prs_ram_sp.v {gate}/rtl/lut/prs_lut_fix_add.v {gate}/rtl/lut/prs_lut_acc.v
prep -top prs_lut_acc

[match *]

[strategy sat]
use sat
depth 5
