[tasks]
prove small
cover small
prove_wide wide
cover_wide wide shallow
prove_slots16 slots16
prove_beats8 beats8
prove_slots16_beats8 slots16_beats8
prove_slots32 slots32
prove_shipped shipped
live small_live bound
cover_live small_live bound wait
bmc small noinv
bmc_wide wide noinv

[options]
prove: mode prove
prove: depth 3
prove_wide: mode prove
prove_wide: depth 3
prove_slots16: mode prove
prove_slots16: depth 3
prove_beats8: mode prove
prove_beats8: depth 3
prove_slots16_beats8: mode prove
prove_slots16_beats8: depth 3
prove_slots32: mode prove
prove_slots32: depth 3
prove_shipped: mode prove
prove_shipped: depth 3
cover: mode cover
cover: depth 30
cover_wide: mode cover
cover_wide: depth 30
live: mode bmc
live: depth 24
cover_live: mode cover
cover_live: depth 22
bmc: mode bmc
bmc: depth 20
bmc_wide: mode bmc
bmc_wide: depth 20
timeout 600

[engines]
small: smtbmc yices
small_live: smtbmc bitwuzla
wide: smtbmc bitwuzla
slots16: smtbmc bitwuzla
beats8: smtbmc bitwuzla
slots16_beats8: smtbmc bitwuzla
slots32: smtbmc bitwuzla
shipped: smtbmc bitwuzla

[script]
small: read_slang -D PRS_FORMAL \
small_live: read_slang -D PRS_FORMAL \
wide: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=8 -G FLIGHT=4 -G BURST_BEATS=4 -G ADDR_W=10 \
slots16: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=16 -G FLIGHT=8 -G BURST_BEATS=4 -G ADDR_W=10 \
beats8: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=8 -G FLIGHT=4 -G BURST_BEATS=8 -G ADDR_W=11 -G JOB_BEATS_W=4 \
slots16_beats8: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=16 -G FLIGHT=8 -G BURST_BEATS=8 -G ADDR_W=11 -G JOB_BEATS_W=4 \
slots32: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=32 -G FLIGHT=16 -G BURST_BEATS=4 -G ADDR_W=10 \
shipped: read_slang -D PRS_FORMAL -G IDS=4 -G SLOTS=32 -G FLIGHT=16 -G BURST_BEATS=16 -G ADDR_W=12 -G JOB_BEATS_W=5 \
bound: -D PRS_WF_LIVE -G WAIT_BOUND=9 -D PRS_WF_NO_INVARIANTS \
wait: -D PRS_WF_WAIT_COVER \
noinv: -D PRS_WF_NO_INVARIANTS \
shallow: -D PRS_WF_NO_REUSE_COVER \
  --top prs_wf_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal_env.sv prs_wf_views.sv prs_wf_formal.sv
prep -top prs_wf_formal

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_gated_reg.v ../../rtl/common/prs_gated_reg.v
rtl/common/prs_gated_fifo.v ../../rtl/common/prs_gated_fifo.v
rtl/common/prs_ram_sp.v ../../rtl/common/prs_ram_sp.v
rtl/wf/prs_wf_issue.v ../../rtl/wf/prs_wf_issue.v
rtl/wf/prs_wf_rob.v ../../rtl/wf/prs_wf_rob.v
rtl/wf/prs_wf_out.v ../../rtl/wf/prs_wf_out.v
rtl/wf/prs_wf.v ../../rtl/wf/prs_wf.v
prs_wf_formal_env.sv
prs_wf_views.sv
prs_wf_rob_invariants.svh
prs_wf_formal.sv
