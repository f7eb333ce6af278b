[tasks]
prove_q1 prove q1
prove_q4 prove q4
bmc_q1 bmc q1
bmc_q4 bmc q4
cover_q1 cover q1
cover_q4 cover q4

[options]
prove: mode prove
bmc: mode bmc
bmc_q1: depth 16
bmc_q4: depth 26
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
q1: read_slang -D PRS_FORMAL -G QUARTERS=1 --top prs_lut_tilebuf_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v prs_ram_sp_formal.v rtl/lut/prs_lut_tilebuf.v rtl/lut/prs_lut_ctrl.v prs_lut_tilebuf_formal.sv
q4: read_slang -D PRS_FORMAL -G QUARTERS=4 --top prs_lut_tilebuf_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v prs_ram_sp_formal.v rtl/lut/prs_lut_tilebuf.v rtl/lut/prs_lut_ctrl.v prs_lut_tilebuf_formal.sv
prep -top prs_lut_tilebuf_formal

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/common/prs_gated_fifo.v ../../rtl/common/prs_gated_fifo.v
rtl/lut/prs_lut_tilebuf.v ../../rtl/lut/prs_lut_tilebuf.v
rtl/lut/prs_lut_ctrl.v ../../rtl/lut/prs_lut_ctrl.v
prs_ram_sp_formal.v
prs_lut_tilebuf_formal.sv
