// Weight fetch: read bursts on m_axi_w and an in-order beat stream to the decoder.
module prs_wf (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_wf_valid,
    prs_wf_cmd_ready,
    prs_seq_wf_slot,
    m_axi_w_arid,
    m_axi_w_araddr,
    m_axi_w_arlen,
    m_axi_w_arsize,
    m_axi_w_arburst,
    m_axi_w_arvalid,
    m_axi_w_arready,
    m_axi_w_rid,
    m_axi_w_rdata,
    m_axi_w_rresp,
    m_axi_w_rlast,
    m_axi_w_rvalid,
    m_axi_w_rready,
    prs_wf_valid,
    prs_dec_wf_ready,
    prs_wf_data,
    prs_wf_resp,
    prs_wf_last,
    prs_wf_slot,
    prs_seq_flush_req,
    prs_seq_flush,
    prs_wf_idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer ADDR_W = 40;
  parameter integer FLIGHT = PRS_WF_FLIGHT;
  // Beats waiting behind an older burst keep their slot, so there are twice as
  // many slots as bursts in flight. 32 slots exactly fill the 256-word macros.
  parameter integer SLOTS = PRS_WF_SLOTS;
  parameter integer BURST_BEATS = PRS_WF_BURST_BEATS;
  parameter integer IDS = PRS_WF_IDS;
  parameter integer DATA_W = PRS_BEAT_W;

  input wire clk;
  input wire rst_n;

  // JOB COMMANDS
  // Only W_ADDR and W_LEN of each job record are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire prs_seq_wf_valid;
  output wire prs_wf_cmd_ready;
  input wire prs_seq_wf_slot;

  // WEIGHT PORT
  output wire [1:0] m_axi_w_arid;
  output wire [ADDR_W-1:0] m_axi_w_araddr;
  output wire [7:0] m_axi_w_arlen;
  output wire [2:0] m_axi_w_arsize;
  output wire [1:0] m_axi_w_arburst;
  output wire m_axi_w_arvalid;
  input wire m_axi_w_arready;
  input wire [1:0] m_axi_w_rid;
  input wire [DATA_W-1:0] m_axi_w_rdata;
  input wire [1:0] m_axi_w_rresp;
  input wire m_axi_w_rlast;
  input wire m_axi_w_rvalid;
  output wire m_axi_w_rready;

  // BEAT STREAM
  output wire prs_wf_valid;
  input wire prs_dec_wf_ready;
  output wire [DATA_W-1:0] prs_wf_data;
  output wire [1:0] prs_wf_resp;
  output wire prs_wf_last;
  output wire prs_wf_slot;

  // FLUSH
  input wire prs_seq_flush_req;
  input wire prs_seq_flush;
  output reg prs_wf_idle;

  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer BEAT_W = $clog2(BURST_BEATS);
  localparam integer ID_W = $clog2(IDS);
  localparam integer LEN_W = 32;
  localparam integer AXI_ID_W = 2;
  localparam integer AXI_LEN_W = 8;

  // JOB FIELDS
  wire [2*ADDR_W-1:0] prs_wf_job_addr;
  wire [ 2*LEN_W-1:0] prs_wf_job_len;

  genvar job;
  generate
    for (job = 0; job < 2; job = job + 1) begin : g_job
      assign prs_wf_job_addr[job*ADDR_W+:ADDR_W] = prs_seq_job_info[job*PRS_JI_W+PRS_JI_W_ADDR+:ADDR_W];
      assign prs_wf_job_len[job*LEN_W+:LEN_W] = prs_seq_job_info[job*PRS_JI_W+PRS_JI_W_LEN+:LEN_W];
    end
  endgenerate

  // BURST ISSUE
  wire              prs_wf_alloc;
  wire [SLOT_W-1:0] prs_wf_alloc_slot;
  wire [BEAT_W-1:0] prs_wf_alloc_len;
  wire              prs_wf_alloc_job;
  wire              prs_wf_alloc_final;
  wire [ SLOTS-1:0] prs_wf_slot_busy;
  wire              prs_wf_flight_full;
  wire [  ID_W-1:0] prs_wf_ar_id;
  wire [BEAT_W-1:0] prs_wf_ar_len;

  prs_wf_issue #(
      .ADDR_W     (ADDR_W),
      .LEN_W      (LEN_W),
      .SLOTS      (SLOTS),
      .BURST_BEATS(BURST_BEATS),
      .SLOT_W     (SLOT_W),
      .BEAT_W     (BEAT_W),
      .ID_W       (ID_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .prs_wf_flush      (prs_seq_flush),
      .prs_wf_flush_req  (prs_seq_flush_req),
      .prs_wf_r_ready    (m_axi_w_rready),
      .prs_wf_cmd_valid  (prs_seq_wf_valid),
      .prs_wf_cmd_ready  (prs_wf_cmd_ready),
      .prs_wf_cmd_slot   (prs_seq_wf_slot),
      .prs_wf_job_addr   (prs_wf_job_addr),
      .prs_wf_job_len    (prs_wf_job_len),
      .prs_wf_slot_busy  (prs_wf_slot_busy),
      .prs_wf_flight_full(prs_wf_flight_full),
      .prs_wf_alloc      (prs_wf_alloc),
      .prs_wf_alloc_slot (prs_wf_alloc_slot),
      .prs_wf_alloc_len  (prs_wf_alloc_len),
      .prs_wf_alloc_job  (prs_wf_alloc_job),
      .prs_wf_alloc_final(prs_wf_alloc_final),
      .prs_wf_ar_id      (prs_wf_ar_id),
      .prs_wf_ar_addr    (m_axi_w_araddr),
      .prs_wf_ar_len     (prs_wf_ar_len),
      .prs_wf_ar_valid   (m_axi_w_arvalid),
      .prs_wf_ar_ready   (m_axi_w_arready)
  );

  assign m_axi_w_arid = {{(AXI_ID_W - ID_W) {1'b0}}, prs_wf_ar_id};
  assign m_axi_w_arlen = {{(AXI_LEN_W - BEAT_W) {1'b0}}, prs_wf_ar_len};
  assign m_axi_w_arsize = PRS_SIZE_64B;
  assign m_axi_w_arburst = PRS_BURST_INCR;

  // REORDER BUFFER
  wire              prs_wf_pending;
  wire              prs_wf_drain_room;
  wire              prs_wf_rd_valid_s2;
  wire [DATA_W-1:0] prs_wf_rd_data_s2;
  wire [       1:0] prs_wf_rd_resp_s2;
  wire              prs_wf_rd_last_s2;
  wire              prs_wf_rd_job_s2;

  // RLAST is not needed because every slot keeps its own burst length, and
  // the upper ID bits are zero when fewer than four IDs are built. The decoder
  // reads only the error bit of RRESP, so RRESP bit 0 is not kept and every
  // error beat reaches it as SLVERR.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              prs_wf_unused_r = m_axi_w_rlast ^ (^m_axi_w_rid) ^ m_axi_w_rresp[0];
  /* verilator lint_on UNUSEDSIGNAL */

  prs_wf_rob #(
      .SLOTS      (SLOTS),
      .FLIGHT     (FLIGHT),
      .BURST_BEATS(BURST_BEATS),
      .IDS        (IDS),
      .SLOT_W     (SLOT_W),
      .BEAT_W     (BEAT_W),
      .ID_W       (ID_W),
      .DATA_W     (DATA_W)
  ) u_rob (
      .clk               (clk),
      .rst_n             (rst_n),
      .prs_wf_flush      (prs_seq_flush),
      .prs_wf_alloc      (prs_wf_alloc),
      .prs_wf_alloc_slot (prs_wf_alloc_slot),
      .prs_wf_alloc_len  (prs_wf_alloc_len),
      .prs_wf_alloc_job  (prs_wf_alloc_job),
      .prs_wf_alloc_final(prs_wf_alloc_final),
      .prs_wf_slot_busy  (prs_wf_slot_busy),
      .prs_wf_flight_full(prs_wf_flight_full),
      .prs_wf_pending    (prs_wf_pending),
      .prs_wf_r_valid    (m_axi_w_rvalid),
      .prs_wf_r_ready    (m_axi_w_rready),
      .prs_wf_r_id       (m_axi_w_rid[ID_W-1:0]),
      .prs_wf_r_data     (m_axi_w_rdata),
      .prs_wf_r_err      (m_axi_w_rresp[1]),
      .prs_wf_drain_room (prs_wf_drain_room),
      .prs_wf_rd_valid_s2(prs_wf_rd_valid_s2),
      .prs_wf_rd_data_s2 (prs_wf_rd_data_s2),
      .prs_wf_rd_resp_s2 (prs_wf_rd_resp_s2),
      .prs_wf_rd_last_s2 (prs_wf_rd_last_s2),
      .prs_wf_rd_job_s2  (prs_wf_rd_job_s2)
  );

  // BEAT STREAM
  prs_wf_out #(
      .DATA_W(DATA_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .prs_wf_flush      (prs_seq_flush),
      .prs_wf_rd_valid_s2(prs_wf_rd_valid_s2),
      .prs_wf_rd_data_s2 (prs_wf_rd_data_s2),
      .prs_wf_rd_resp_s2 (prs_wf_rd_resp_s2),
      .prs_wf_rd_last_s2 (prs_wf_rd_last_s2),
      .prs_wf_rd_job_s2  (prs_wf_rd_job_s2),
      .prs_wf_drain_room (prs_wf_drain_room),
      .prs_wf_valid      (prs_wf_valid),
      .prs_dec_wf_ready  (prs_dec_wf_ready),
      .prs_wf_data       (prs_wf_data),
      .prs_wf_resp       (prs_wf_resp),
      .prs_wf_last       (prs_wf_last),
      .prs_wf_slot       (prs_wf_slot)
  );

  // IDLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_idle <= 1'b1;
    end else begin
      prs_wf_idle <= !prs_wf_pending && !prs_wf_alloc;
    end
  end

endmodule
