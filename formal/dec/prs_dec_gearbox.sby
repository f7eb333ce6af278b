[tasks]
prove_l96 prove l96
prove_l24 prove l24
bmc_l96 bmc l96
bmc_l24 bmc l24
cover_l96 cover l96
cover_l24 cover l24

[options]
prove: mode prove
bmc: mode bmc
bmc_l96: depth 6
bmc_l24: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
l96: read_slang -D PRS_FORMAL -G LANES=96 --top prs_dec_gearbox_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
l24: read_slang -D PRS_FORMAL -G LANES=24 --top prs_dec_gearbox_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
prep -top prs_dec_gearbox_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/dec/prs_dec_gearbox.v ../../rtl/dec/prs_dec_gearbox.v
prs_dec_gearbox_formal.sv
