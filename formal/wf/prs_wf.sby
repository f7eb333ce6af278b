[tasks]
bmc
bmc_no_flush
prove
cover

[options]
bmc: mode bmc
bmc: depth 17
bmc_no_flush: mode bmc
bmc_no_flush: depth 22
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
bmc_no_flush: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -D PRS_WF_FORMAL --top prs_wf_formal -I rtl/include rtl/common/prs_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal.sv
cover: read_slang -D PRS_WF_FORMAL --top prs_wf_formal -I rtl/include rtl/common/prs_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal.sv
prove: read_slang -D PRS_WF_FORMAL --top prs_wf_formal -I rtl/include rtl/common/prs_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal.sv
bmc_no_flush: read_slang -D PRS_WF_FORMAL -D PRS_WF_FORMAL_NO_FLUSH --top prs_wf_formal -I rtl/include rtl/common/prs_fifo.v rtl/common/prs_ram_sp.v rtl/wf/prs_wf_issue.v rtl/wf/prs_wf_rob.v rtl/wf/prs_wf_out.v rtl/wf/prs_wf.v prs_wf_formal.sv
prep -top prs_wf_formal

[files]
rtl/include/prs_defs.vh ../../rtl/include/prs_defs.vh
rtl/include/prs_cmd.vh ../../rtl/include/prs_cmd.vh
rtl/common/prs_fifo.v ../../rtl/common/prs_fifo.v
rtl/common/prs_ram_sp.v ../../rtl/common/prs_ram_sp.v
rtl/wf/prs_wf_issue.v ../../rtl/wf/prs_wf_issue.v
rtl/wf/prs_wf_rob.v ../../rtl/wf/prs_wf_rob.v
rtl/wf/prs_wf_out.v ../../rtl/wf/prs_wf_out.v
rtl/wf/prs_wf.v ../../rtl/wf/prs_wf.v
prs_wf_formal.sv
