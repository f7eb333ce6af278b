[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D PRS_FORMAL --top prs_wf_formal -I rtl/include rtl/common/prs_gated_reg.v rtl/common/prs_gated_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal_env.sv prs_wf_views.sv prs_wf_formal.sv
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
