[tasks]
shape_l96 prove s0_l96
shape_l24 prove s0_l24
place_l96 prove s1_l96
place_l24 prove s1_l24
queue_l96 prove s2_l96
queue_l24 prove s2_l24
rows_l96 prove s3_l96
rows_l24 prove s3_l24
cover_l96 cover s4_l96
cover_l24 cover s4_l24
bmc_l96 bmc s4_l96
bmc_l24 bmc s4_l24
shift_l96 lemma s5_l96
shift_l24 lemma s5_l24

[options]
prove: mode prove
prove: depth 2
lemma: mode prove
lemma: depth 1
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc_l96: depth 6
bmc_l24: depth 8
timeout 600

[engines]
prove: smtbmc bitwuzla
lemma: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
s0_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=0 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s0_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=0 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s1_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=1 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s1_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=1 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s2_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=2 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s2_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=2 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s3_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=3 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s3_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=3 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s4_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=4 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s5_l96: read_slang -D PRS_FORMAL -G LANES=96 -G STAGE=5 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s4_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=4 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
s5_l24: read_slang -D PRS_FORMAL -G LANES=24 -G STAGE=5 --top prs_dec_gearbox_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_gearbox.v prs_dec_gearbox_formal.sv
prep -top prs_dec_gearbox_formal
flatten
memory_map
bmc: techmap
opt -fast
setundef -anyseq

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/dec/prs_dec_gearbox.v ../../rtl/dec/prs_dec_gearbox.v
formal/include/prs_formal_track.svh ../include/prs_formal_track.svh
prs_dec_gearbox_invariants.svh
prs_dec_gearbox_formal.sv
