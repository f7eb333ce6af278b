// Bound checker of the data port arbiter.
module prs_seq_dport_chk #(
    parameter integer ADDR_W = 40
) (
    input wire              clk,
    input wire              rst_n,
    input wire              fetch_ar_valid,
    input wire              fetch_r_valid,
    input wire              rec_aw_valid,
    input wire              rec_w_ready,
    input wire              prs_seq_act_ar_ready,
    input wire              prs_seq_act_r_valid,
    input wire              prs_seq_dq_aw_ready,
    input wire              prs_seq_dq_w_ready,
    input wire              prs_seq_dq_b_valid,
    input wire              rec_b_valid,
    input wire              order_valid,
    input wire [       2:0] order_count,
    input wire [       0:0] m_axi_d_awid,
    input wire [ADDR_W-1:0] m_axi_d_awaddr,
    input wire [       7:0] m_axi_d_awlen,
    input wire              m_axi_d_awvalid,
    input wire              m_axi_d_awready,
    input wire [     511:0] m_axi_d_wdata,
    input wire [      63:0] m_axi_d_wstrb,
    input wire              m_axi_d_wlast,
    input wire              m_axi_d_wvalid,
    input wire              m_axi_d_wready,
    input wire [       0:0] m_axi_d_bid,
    input wire              m_axi_d_bvalid,
    input wire              m_axi_d_bready,
    input wire [       0:0] m_axi_d_arid,
    input wire [ADDR_W-1:0] m_axi_d_araddr,
    input wire [       7:0] m_axi_d_arlen,
    input wire              m_axi_d_arvalid,
    input wire              m_axi_d_arready,
    input wire [       0:0] m_axi_d_rid,
    input wire              m_axi_d_rvalid,
    input wire              m_axi_d_rready
);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !(m_axi_d_arvalid || m_axi_d_awvalid || m_axi_d_wvalid || m_axi_d_rready || m_axi_d_bready ||
        prs_seq_act_ar_ready || prs_seq_dq_aw_ready || prs_seq_dq_w_ready || prs_seq_act_r_valid ||
        prs_seq_dq_b_valid || fetch_r_valid || rec_b_valid));

  // PORT HANDSHAKES
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_d_arvalid && !m_axi_d_arready) |=>
      (m_axi_d_arvalid && $stable(
      m_axi_d_arid
  ) && $stable(
      m_axi_d_araddr
  ) && $stable(
      m_axi_d_arlen
  )));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_d_awvalid && !m_axi_d_awready) |=>
      (m_axi_d_awvalid && $stable(
      m_axi_d_awid
  ) && $stable(
      m_axi_d_awaddr
  ) && $stable(
      m_axi_d_awlen
  )));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_d_wvalid && !m_axi_d_wready) |=>
      (m_axi_d_wvalid && $stable(
      m_axi_d_wdata
  ) && $stable(
      m_axi_d_wstrb
  ) && $stable(
      m_axi_d_wlast
  )));

  // Every reader reserves room before its request, so RREADY and BREADY
  // never drop once the block is out of reset.
  a_rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_d_rready |=> m_axi_d_rready);

  a_bready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_d_bready |=> m_axi_d_bready);

  // ARBITRATION
  a_fetch_first :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ar_valid |-> !prs_seq_act_ar_ready);

  a_record_first :
  assert property (@(posedge clk) disable iff (!rst_n) rec_aw_valid |-> !prs_seq_dq_aw_ready);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_seq_dq_w_ready || rec_w_ready) |-> order_valid && (order_count != 3'd0));

  a_one_w_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(prs_seq_dq_w_ready && rec_w_ready));

  // ROUTING
  a_r_route_seq :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_r_valid |-> $past(
      m_axi_d_rvalid && m_axi_d_rready && (m_axi_d_rid == 1'b0)
  ));

  a_r_route_act :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_act_r_valid |-> $past(
      m_axi_d_rvalid && m_axi_d_rready && (m_axi_d_rid == 1'b1)
  ));

  a_b_route_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rec_b_valid |-> $past(
      m_axi_d_bvalid && m_axi_d_bready && (m_axi_d_bid == 1'b0)
  ));

  a_b_route_dq :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_dq_b_valid |-> $past(
      m_axi_d_bvalid && m_axi_d_bready && (m_axi_d_bid == 1'b1)
  ));

endmodule

bind prs_seq_dport prs_seq_dport_chk #(
    .ADDR_W(ADDR_W)
) u_prs_seq_dport_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fetch_ar_valid      (fetch_ar_valid),
    .fetch_r_valid       (fetch_r_valid),
    .rec_aw_valid        (rec_aw_valid),
    .rec_w_ready         (rec_w_ready),
    .prs_seq_act_ar_ready(prs_seq_act_ar_ready),
    .prs_seq_act_r_valid (prs_seq_act_r_valid),
    .prs_seq_dq_aw_ready (prs_seq_dq_aw_ready),
    .prs_seq_dq_w_ready  (prs_seq_dq_w_ready),
    .prs_seq_dq_b_valid  (prs_seq_dq_b_valid),
    .rec_b_valid         (rec_b_valid),
    .order_valid         (order_valid),
    .order_count         (order_count),
    .m_axi_d_awid        (m_axi_d_awid),
    .m_axi_d_awaddr      (m_axi_d_awaddr),
    .m_axi_d_awlen       (m_axi_d_awlen),
    .m_axi_d_awvalid     (m_axi_d_awvalid),
    .m_axi_d_awready     (m_axi_d_awready),
    .m_axi_d_wdata       (m_axi_d_wdata),
    .m_axi_d_wstrb       (m_axi_d_wstrb),
    .m_axi_d_wlast       (m_axi_d_wlast),
    .m_axi_d_wvalid      (m_axi_d_wvalid),
    .m_axi_d_wready      (m_axi_d_wready),
    .m_axi_d_bid         (m_axi_d_bid),
    .m_axi_d_bvalid      (m_axi_d_bvalid),
    .m_axi_d_bready      (m_axi_d_bready),
    .m_axi_d_arid        (m_axi_d_arid),
    .m_axi_d_araddr      (m_axi_d_araddr),
    .m_axi_d_arlen       (m_axi_d_arlen),
    .m_axi_d_arvalid     (m_axi_d_arvalid),
    .m_axi_d_arready     (m_axi_d_arready),
    .m_axi_d_rid         (m_axi_d_rid),
    .m_axi_d_rvalid      (m_axi_d_rvalid),
    .m_axi_d_rready      (m_axi_d_rready)
);
