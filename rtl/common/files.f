rtl/common/prs_sync_rst.v
rtl/common/prs_clk_gate.v
rtl/common/prs_gated_reg.v
rtl/common/prs_gated_fifo.v
rtl/common/prs_ram_sp.v
rtl/common/prs_ram_sp_keep.v
rtl/common/prs_entry_store.v
rtl/common/prs_fifo.v
