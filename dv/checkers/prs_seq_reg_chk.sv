// Bound checker of the AXI4-Lite register file.
module prs_seq_reg_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire        aw_full,
    input wire        w_full,
    input wire        ar_full,
    input wire        rd_fire,
    input wire [15:0] ring_size,
    input wire [15:0] ring_head,
    input wire [15:0] ring_tail,
    input wire [15:0] ring_done,
    input wire        halted,
    input wire [ 1:0] irq_status,
    input wire [ 1:0] irq_enable,
    input wire        err_set,
    input wire        irq_done,
    input wire        irq
);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid || irq));

  // HANDSHAKES
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(
      s_axil_bresp
  )));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_rvalid && !s_axil_rready) |=> (s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  )));

  // Each channel takes a request only into its empty buffer.
  a_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_awready |-> !aw_full) and (s_axil_wready |-> !w_full) and
      (s_axil_arready |-> !ar_full));

  a_fill_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) ($rose(
      aw_full
  ) |-> $past(
      s_axil_awvalid && s_axil_awready
  )) and($rose(
      w_full
  ) |-> $past(
      s_axil_wvalid && s_axil_wready
  )) and($rose(
      ar_full
  ) |-> $past(
      s_axil_arvalid && s_axil_arready
  )));

  // A read waits only for a write applied in the same cycle
  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_full && w_full && (!s_axil_bvalid || s_axil_bready)) |-> !rd_fire);

  a_read_not_behind_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_full && (!s_axil_rvalid || s_axil_rready) &&
      !(aw_full && w_full && (!s_axil_bvalid || s_axil_bready))) |-> rd_fire);

  // RING INDICES
  a_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_size == 16'd0) || (ring_head < ring_size));

  a_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_size == 16'd0) || (ring_tail < ring_size));

  a_done_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_size == 16'd0) || (ring_done < ring_size));

  // STATUS AND INTERRUPT
  a_halt_by_error :
  assert property (@(posedge clk) disable iff (!rst_n) (halted && !$past(
      halted
  )) |-> $past(
      err_set
  ));

  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_set |=> irq_status[1]) and (irq_done |=> irq_status[0]));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule

bind prs_reg prs_seq_reg_chk u_prs_seq_reg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .aw_full       (aw_full),
    .w_full        (w_full),
    .ar_full       (ar_full),
    .rd_fire       (rd_fire),
    .ring_size     (prs_reg_ring_size),
    .ring_head     (prs_reg_ring_head),
    .ring_tail     (prs_reg_ring_tail),
    .ring_done     (prs_reg_ring_done),
    .halted        (prs_reg_halted),
    .irq_status    (irq_status),
    .irq_enable    (irq_enable),
    .err_set       (prs_seq_err_set),
    .irq_done      (prs_seq_irq_done),
    .irq           (irq)
);
