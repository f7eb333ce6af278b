[tasks]
bmc_l96 bmc d96
bmc_l24 bmc d24
count_l96 count c96
count_l24 count c24
cover_l96 cover d96
cover_l24 cover d24
deep_l24 deep e24
control_l96 prove i1_96
control_l24 prove i1_24
data_l96 prove i2_96
data_l24 prove i2_24
push_l96 prove i3_96
push_l24 prove i3_24

[options]
bmc: mode bmc
bmc_l96: depth 7
bmc_l24: depth 8
count: mode bmc
count: depth 11
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 2
deep: mode bmc
deep: depth 10
~deep: timeout 600
deep: timeout 1200

[engines]
bmc: abc bmc3
count: smtbmc bitwuzla
deep: smtbmc bitwuzla
cover: smtbmc yices
prove: smtbmc bitwuzla

[script]
d96: read_slang -D PRS_FORMAL -G LANES=96 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i1_96: read_slang -D PRS_FORMAL -G LANES=96 -G INVARIANTS=1 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i2_96: read_slang -D PRS_FORMAL -G LANES=96 -G INVARIANTS=2 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i3_96: read_slang -D PRS_FORMAL -G LANES=96 -G INVARIANTS=3 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
d24: read_slang -D PRS_FORMAL -G LANES=24 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i1_24: read_slang -D PRS_FORMAL -G LANES=24 -G INVARIANTS=1 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i2_24: read_slang -D PRS_FORMAL -G LANES=24 -G INVARIANTS=2 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
i3_24: read_slang -D PRS_FORMAL -G LANES=24 -G INVARIANTS=3 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
e24: read_slang -D PRS_FORMAL -G LANES=24 -G MAX_ROWS=1 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
c96: read_slang -D PRS_FORMAL -G LANES=96 -G TAGS=0 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
c24: read_slang -D PRS_FORMAL -G LANES=24 -G TAGS=0 --top prs_dec_formal -I rtl/include -I formal/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/dec/prs_dec_5t.v rtl/dec/prs_dec_unpack.v rtl/dec/prs_dec_meta.v prs_dec_gearbox_free.v rtl/dec/prs_dec.v prs_dec_formal_beat.sv prs_dec_formal.sv
prep -top prs_dec_formal
flatten
memory_map
bmc: techmap
opt -fast
setundef -anyseq

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/common/prs_gated_fifo.v ../../rtl/common/prs_gated_fifo.v
rtl/dec/prs_dec_5t.v ../../rtl/dec/prs_dec_5t.v
rtl/dec/prs_dec_unpack.v ../../rtl/dec/prs_dec_unpack.v
rtl/dec/prs_dec_meta.v ../../rtl/dec/prs_dec_meta.v
rtl/dec/prs_dec.v ../../rtl/dec/prs_dec.v
formal/include/prs_formal_track.svh ../include/prs_formal_track.svh
prs_dec_gearbox_free.v
prs_dec_formal.sv
prs_dec_formal_beat.sv
prs_dec_invariants.svh
