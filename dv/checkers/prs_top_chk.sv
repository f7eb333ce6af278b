// Bound checker of the top-level ports during reset.
module prs_top_chk (
    input wire clk,
    input wire rst_n,
    input wire rst_sync_n,
    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire m_axi_w_arvalid,
    input wire m_axi_w_rready,
    input wire m_axi_d_awvalid,
    input wire m_axi_d_wvalid,
    input wire m_axi_d_bready,
    input wire m_axi_d_arvalid,
    input wire m_axi_d_rready,
    input wire irq
);

  wire port_active = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
      s_axil_rvalid || m_axi_w_arvalid || m_axi_w_rready || m_axi_d_awvalid || m_axi_d_wvalid ||
      m_axi_d_bready || m_axi_d_arvalid || m_axi_d_rready;

  // FIRST RESET
  // Every assertion of the design is off until the second clock edge of the
  // first reset. Time 0 can bring a clock edge out of the random initial
  // state, and a flop whose reset input starts low sees no falling edge in
  // simulation and only resets at a clock, where a level-sensitive reset in
  // silicon acts at once.
  reg [1:0] reset_edges;
  reg       checking;

  initial begin
    reset_edges = 2'd0;
    checking    = 1'b0;
    $assertoff;
  end

  always @(posedge clk) begin
    if (!rst_sync_n && reset_edges != 2'd2) begin
      reset_edges <= reset_edges + 2'd1;
    end
  end

  always @(negedge clk) begin
    if (reset_edges == 2'd2 && !checking) begin
      checking <= 1'b1;
      $asserton;
    end
  end

  // RESET
  // Both clock edges are sampled so a reset pulse shorter than a cycle is seen.
  a_reset_quiet_rise :
  assert property (@(posedge clk) (!rst_n || !rst_sync_n) |-> !(port_active || irq));

  a_reset_quiet_fall :
  assert property (@(negedge clk) (!rst_n || !rst_sync_n) |-> !(port_active || irq));

endmodule

bind prs_top prs_top_chk u_prs_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .m_axi_w_arvalid(m_axi_w_arvalid),
    .m_axi_w_rready (m_axi_w_rready),
    .m_axi_d_awvalid(m_axi_d_awvalid),
    .m_axi_d_wvalid (m_axi_d_wvalid),
    .m_axi_d_bready (m_axi_d_bready),
    .m_axi_d_arvalid(m_axi_d_arvalid),
    .m_axi_d_rready (m_axi_d_rready),
    .irq            (irq)
);
