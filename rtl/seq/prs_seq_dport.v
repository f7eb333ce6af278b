// Arbiter of the m_axi_d data port.
module prs_seq_dport #(
    parameter integer ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR READS
    input  wire              fetch_ar_valid,
    output wire              fetch_ar_ready,
    input  wire [ADDR_W-1:0] fetch_ar_addr,
    output reg               fetch_r_valid,
    output wire [     511:0] fetch_r_data,
    output wire [       1:0] fetch_r_resp,

    // RECORD WRITES
    input  wire              rec_aw_valid,
    output wire              rec_aw_ready,
    input  wire [ADDR_W-1:0] rec_aw_addr,
    input  wire              rec_w_valid,
    output wire              rec_w_ready,
    input  wire [     511:0] rec_w_data,
    output reg               rec_b_valid,
    output wire [       1:0] rec_b_resp,

    // ACTIVATION READS
    input  wire              prs_act_ar_valid,
    input  wire [ADDR_W-1:0] prs_act_ar_addr,
    input  wire [       7:0] prs_act_ar_len,
    output wire              prs_seq_act_ar_ready,
    output reg               prs_seq_act_r_valid,
    output wire [     511:0] prs_seq_act_r_data,
    output wire [       1:0] prs_seq_act_r_resp,
    output wire              prs_seq_act_r_last,

    // OUTPUT WRITES
    input  wire              prs_dq_aw_valid,
    input  wire [ADDR_W-1:0] prs_dq_aw_addr,
    input  wire [       7:0] prs_dq_aw_len,
    input  wire              prs_dq_w_valid,
    input  wire [     511:0] prs_dq_w_data,
    input  wire [      63:0] prs_dq_w_strb,
    input  wire              prs_dq_w_last,
    output wire              prs_seq_dq_aw_ready,
    output wire              prs_seq_dq_w_ready,
    output reg               prs_seq_dq_b_valid,
    output wire [       1:0] prs_seq_dq_b_resp,

    // PORT
    output wire [       0:0] m_axi_d_awid,
    output wire [ADDR_W-1:0] m_axi_d_awaddr,
    output wire [       7:0] m_axi_d_awlen,
    output wire [       2:0] m_axi_d_awsize,
    output wire [       1:0] m_axi_d_awburst,
    output wire              m_axi_d_awvalid,
    input  wire              m_axi_d_awready,
    output wire [     511:0] m_axi_d_wdata,
    output wire [      63:0] m_axi_d_wstrb,
    output wire              m_axi_d_wlast,
    output wire              m_axi_d_wvalid,
    input  wire              m_axi_d_wready,
    input  wire [       0:0] m_axi_d_bid,
    input  wire [       1:0] m_axi_d_bresp,
    input  wire              m_axi_d_bvalid,
    output reg               m_axi_d_bready,
    output wire [       0:0] m_axi_d_arid,
    output wire [ADDR_W-1:0] m_axi_d_araddr,
    output wire [       7:0] m_axi_d_arlen,
    output wire [       2:0] m_axi_d_arsize,
    output wire [       1:0] m_axi_d_arburst,
    output wire              m_axi_d_arvalid,
    input  wire              m_axi_d_arready,
    input  wire [       0:0] m_axi_d_rid,
    input  wire [     511:0] m_axi_d_rdata,
    input  wire [       1:0] m_axi_d_rresp,
    input  wire              m_axi_d_rlast,
    input  wire              m_axi_d_rvalid,
    output reg               m_axi_d_rready
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AX_W = 1 + ADDR_W + 8;  // id, address, length
  localparam integer W_W = 512 + 64 + 1;  // data, strobes, last
  localparam integer ORDER_DEPTH = 4;  // write bursts between AW and last W

  assign m_axi_d_arsize  = PRS_SIZE_64B;
  assign m_axi_d_arburst = PRS_BURST_INCR;
  assign m_axi_d_awsize  = PRS_SIZE_64B;
  assign m_axi_d_awburst = PRS_BURST_INCR;

  // READ ADDRESS
  // Descriptor reads win, because at most one is outstanding.
  wire ar_in_ready;
  wire [AX_W-1:0] ar_in_data = fetch_ar_valid ? {PRS_DID_SEQ, fetch_ar_addr, 8'd0} :
      {PRS_DID_ACT, prs_act_ar_addr, prs_act_ar_len};

  assign fetch_ar_ready       = ar_in_ready;
  assign prs_seq_act_ar_ready = ar_in_ready && !fetch_ar_valid;

  prs_seq_slice #(
      .WIDTH(AX_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_ar_valid || prs_act_ar_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(m_axi_d_arvalid),
      .out_ready(m_axi_d_arready),
      .out_data ({m_axi_d_arid, m_axi_d_araddr, m_axi_d_arlen})
  );

  // READ DATA
  reg [511:0] r_data;
  reg [  1:0] r_resp;
  reg         r_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_d_rready      <= 1'b0;
      fetch_r_valid       <= 1'b0;
      prs_seq_act_r_valid <= 1'b0;
    end else begin
      m_axi_d_rready      <= 1'b1;
      fetch_r_valid       <= m_axi_d_rvalid && m_axi_d_rready && (m_axi_d_rid == PRS_DID_SEQ);
      prs_seq_act_r_valid <= m_axi_d_rvalid && m_axi_d_rready && (m_axi_d_rid == PRS_DID_ACT);
    end
  end

  // Read data is a pulse stream, so the beat is only needed in the cycle
  // after it arrives and its flops load without an enable.
  always @(posedge clk) begin
    r_data <= m_axi_d_rdata;
    r_resp <= m_axi_d_rresp;
    r_last <= m_axi_d_rlast;
  end

  assign fetch_r_data       = r_data;
  assign fetch_r_resp       = r_resp;
  assign prs_seq_act_r_data = r_data;
  assign prs_seq_act_r_resp = r_resp;
  assign prs_seq_act_r_last = r_last;

  // WRITE ADDRESS
  // Every accepted AW queues its source, and W beats follow that order.
  wire aw_in_ready;
  wire order_in_ready;
  wire order_valid;
  wire order_head;
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] order_count;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  wire [AX_W-1:0] aw_in_data = rec_aw_valid ? {PRS_DID_SEQ, rec_aw_addr, 8'd0} :
      {PRS_DID_DQ, prs_dq_aw_addr, prs_dq_aw_len};
  wire aw_in_valid = (rec_aw_valid || prs_dq_aw_valid) && order_in_ready;
  wire aw_fire = aw_in_valid && aw_in_ready;

  assign rec_aw_ready        = aw_in_ready && order_in_ready;
  assign prs_seq_dq_aw_ready = aw_in_ready && order_in_ready && !rec_aw_valid;

  prs_seq_slice #(
      .WIDTH(AX_W)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in_data),
      .out_valid(m_axi_d_awvalid),
      .out_ready(m_axi_d_awready),
      .out_data ({m_axi_d_awid, m_axi_d_awaddr, m_axi_d_awlen})
  );

  // WRITE DATA
  wire w_in_ready;
  wire w_from_dq = order_valid && order_head;
  wire w_from_rec = order_valid && !order_head;
  wire w_in_valid = (w_from_dq && prs_dq_w_valid) || (w_from_rec && rec_w_valid);
  wire [W_W-1:0] w_in_data = order_head ? {prs_dq_w_data, prs_dq_w_strb, prs_dq_w_last} :
      {rec_w_data, {64{1'b1}}, 1'b1};
  wire w_in_last = order_head ? prs_dq_w_last : 1'b1;

  assign prs_seq_dq_w_ready = w_from_dq && w_in_ready;
  assign rec_w_ready        = w_from_rec && w_in_ready;

  prs_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH),
      .CNT_W(3)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (order_in_ready),
      .in_data  (!rec_aw_valid),
      .out_valid(order_valid),
      .out_ready(w_in_valid && w_in_ready && w_in_last),
      .out_data (order_head),
      .count    (order_count)
  );

  prs_seq_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(m_axi_d_wvalid),
      .out_ready(m_axi_d_wready),
      .out_data ({m_axi_d_wdata, m_axi_d_wstrb, m_axi_d_wlast})
  );

  // WRITE RESPONSE
  reg [1:0] b_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_d_bready     <= 1'b0;
      rec_b_valid        <= 1'b0;
      prs_seq_dq_b_valid <= 1'b0;
      b_resp             <= PRS_RESP_OKAY;
    end else begin
      m_axi_d_bready     <= 1'b1;
      rec_b_valid        <= m_axi_d_bvalid && m_axi_d_bready && (m_axi_d_bid == PRS_DID_SEQ);
      prs_seq_dq_b_valid <= m_axi_d_bvalid && m_axi_d_bready && (m_axi_d_bid == PRS_DID_DQ);
      if (m_axi_d_bvalid && m_axi_d_bready) begin
        b_resp <= m_axi_d_bresp;
      end
    end
  end

  assign rec_b_resp        = b_resp;
  assign prs_seq_dq_b_resp = b_resp;

endmodule
