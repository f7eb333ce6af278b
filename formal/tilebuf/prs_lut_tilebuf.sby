[tasks]
prove_q1 prove q1
prove_q4 prove q4
cover_q1 cover q1
cover_q4 cover q4
bmc_q1 bmc q1
bmc_q4 bmc q4

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60
bmc: mode bmc
bmc: depth 13
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc boolector
bmc: smtbmc yices

[script]
prove: read_slang -D PRS_FORMAL -I rtl/include -I . rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v prs_ram_sp_formal.v rtl/lut/prs_lut_tilebuf.v rtl/lut/prs_lut_ctrl.v prs_lut_ctrl_view.sv --top prs_lut_tilebuf_formal prs_lut_tilebuf_formal.sv \
cover: read_slang -D PRS_FORMAL -D PRS_FORMAL_PACED -G ROW_W=2 -I rtl/include -I . rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v prs_ram_sp_formal.v rtl/lut/prs_lut_tilebuf.v rtl/lut/prs_lut_ctrl.v prs_lut_ctrl_view.sv --top prs_lut_tilebuf_formal prs_lut_tilebuf_formal.sv \
bmc: read_slang -D PRS_FORMAL -D PRS_FORMAL_NO_INVARIANTS -G ROW_W=2 -I rtl/include -I . rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v prs_ram_sp_formal.v rtl/lut/prs_lut_tilebuf.v rtl/lut/prs_lut_ctrl.v prs_lut_ctrl_view.sv --top prs_lut_tilebuf_formal prs_lut_tilebuf_formal.sv \
q1:   -G QUARTERS=1
q4:   -G QUARTERS=4
prep -top prs_lut_tilebuf_formal

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/common/prs_gated_fifo.v ../../rtl/common/prs_gated_fifo.v
rtl/lut/prs_lut_tilebuf.v ../../rtl/lut/prs_lut_tilebuf.v
rtl/lut/prs_lut_ctrl.v ../../rtl/lut/prs_lut_ctrl.v
prs_ram_sp_formal.v
prs_lut_ctrl_view.sv
prs_lut_tilebuf_invariants.svh
prs_lut_tilebuf_formal.sv
