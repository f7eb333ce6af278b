[tasks]
bmc_l96 bmc l96
bmc_l24 bmc l24
cover_l96 cover l96
cover_l24 cover l24

[options]
bmc: mode bmc
bmc_l96: depth 7
bmc_l24: depth 8
cover: mode cover
cover: depth 16
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
l96: read_slang -D PRS_FORMAL -G LANES=96 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v rtl/dec/prs_dec_beat_buf.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal.sv
l24: read_slang -D PRS_FORMAL -G LANES=24 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v rtl/dec/prs_dec_beat_buf.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal.sv
prep -top prs_dec_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/dec/prs_dec_5t.v ../../rtl/dec/prs_dec_5t.v
rtl/dec/prs_dec_unpack.v ../../rtl/dec/prs_dec_unpack.v
rtl/dec/prs_dec_meta.v ../../rtl/dec/prs_dec_meta.v
rtl/dec/prs_dec_beat_buf.v ../../rtl/dec/prs_dec_beat_buf.v
rtl/dec/prs_dec.v ../../rtl/dec/prs_dec.v
formal/include/prs_formal_track.svh ../include/prs_formal_track.svh
prs_dec_gearbox_free.v
prs_dec_formal.sv
