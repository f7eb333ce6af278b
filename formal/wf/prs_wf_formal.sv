// Formal harness of the weight fetch: free read responder and two tagged beats.
module prs_wf_formal #(
    parameter integer SLOTS       = 4,
    parameter integer FLIGHT      = 2,
    parameter integer BURST_BEATS = 2,
    parameter integer IDS         = 2,
    parameter integer ADDR_W      = 8,
    parameter integer JOB_BEATS_W = 3,
    parameter integer WAIT_BOUND  = 64
) (
    input wire clk,
    input wire rst_n,

    // JOBS
    input wire                   cmd_valid,
    input wire                   cmd_slot,
    input wire [     ADDR_W-7:0] job_block0,
    input wire [     ADDR_W-7:0] job_block1,
    input wire [JOB_BEATS_W-1:0] job_beats0,
    input wire [JOB_BEATS_W-1:0] job_beats1,

    // PORT
    input wire       arready,
    input wire       rvalid,
    input wire [1:0] rid,
    input wire [1:0] rdata,
    input wire [1:0] rresp,

    // DECODER AND FLUSH
    input wire dec_ready,
    input wire flush_req,
    input wire flush,

    // TAG CHOICE
    input wire                           first_pick,
    input wire [$clog2(BURST_BEATS)-1:0] first_pick_beat,
    input wire                           second_pick,
    input wire [$clog2(BURST_BEATS)-1:0] second_pick_beat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = $clog2(BURST_BEATS);
  localparam integer ID_W = $clog2(IDS);

  // JOB RECORDS
  // A job is read only when its command is taken, so the fields are free on
  // every other cycle.
  reg [2*PRS_JI_W-1:0] job_info;

  always @(*) begin
    job_info = {2 * PRS_JI_W{1'b0}};
    job_info[PRS_JI_W_ADDR+:ADDR_W] = {job_block0, 6'd0};
    job_info[PRS_JI_W_LEN+:32] = {{(26 - JOB_BEATS_W) {1'b0}}, job_beats0, 6'd0};
    job_info[PRS_JI_W+PRS_JI_W_ADDR+:ADDR_W] = {job_block1, 6'd0};
    job_info[PRS_JI_W+PRS_JI_W_LEN+:32] = {{(26 - JOB_BEATS_W) {1'b0}}, job_beats1, 6'd0};
  end

  // DESIGN
  wire [       1:0] m_arid;
  wire [ADDR_W-1:0] m_araddr;
  wire [       7:0] m_arlen;
  wire [       2:0] m_arsize;
  wire [       1:0] m_arburst;
  wire              m_arvalid;
  wire              m_rready;
  wire              cmd_ready;
  wire              out_valid;
  wire [       1:0] out_data;
  wire [       1:0] out_resp;
  wire              out_last;
  wire              out_slot;
  wire              idle;
  wire              rlast;

  prs_wf #(
      .ADDR_W     (ADDR_W),
      .SLOTS      (SLOTS),
      .FLIGHT     (FLIGHT),
      .BURST_BEATS(BURST_BEATS),
      .IDS        (IDS),
      .DATA_W     (2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .prs_seq_job_info (job_info),
      .prs_seq_wf_valid (cmd_valid),
      .prs_wf_cmd_ready (cmd_ready),
      .prs_seq_wf_slot  (cmd_slot),
      .m_axi_w_arid     (m_arid),
      .m_axi_w_araddr   (m_araddr),
      .m_axi_w_arlen    (m_arlen),
      .m_axi_w_arsize   (m_arsize),
      .m_axi_w_arburst  (m_arburst),
      .m_axi_w_arvalid  (m_arvalid),
      .m_axi_w_arready  (arready),
      .m_axi_w_rid      (rid),
      .m_axi_w_rdata    (rdata),
      .m_axi_w_rresp    (rresp),
      .m_axi_w_rlast    (rlast),
      .m_axi_w_rvalid   (rvalid),
      .m_axi_w_rready   (m_rready),
      .prs_wf_valid     (out_valid),
      .prs_dec_wf_ready (dec_ready),
      .prs_wf_data      (out_data),
      .prs_wf_resp      (out_resp),
      .prs_wf_last      (out_last),
      .prs_wf_slot      (out_slot),
      .prs_seq_flush_req(flush_req),
      .prs_seq_flush    (flush),
      .prs_wf_idle      (idle)
  );

  // RESPONDER AND TAGS
  wire       ar_fire = m_arvalid && arready;
  wire       r_fire = rvalid && m_rready;
  wire       r_known;
  wire [1:0] r_symbol;
  reg        init_done = 1'b0;

  always @(posedge clk) begin
    init_done <= 1'b1;
  end

  prs_wf_formal_env #(
      .SLOTS      (SLOTS),
      .BURST_BEATS(BURST_BEATS),
      .IDS        (IDS),
      .BEAT_W     (BEAT_W),
      .ID_W       (ID_W)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .ar_fire         (ar_fire),
      .ar_index        (m_arid[ID_W-1:0]),
      .ar_last         (m_arlen[BEAT_W-1:0]),
      .r_fire          (r_fire),
      .rid             (rid),
      .r_err           (rresp[1]),
      .r_known         (r_known),
      .rlast           (rlast),
      .r_symbol        (r_symbol),
      .out_fire        (out_valid && dec_ready),
      .out_data        (out_data),
      .out_resp        (out_resp),
      .first_pick      (first_pick),
      .first_pick_beat (first_pick_beat),
      .second_pick     (second_pick),
      .second_pick_beat(second_pick_beat)
  );

  // ENVIRONMENT
  assume property (@(posedge clk) init_done == rst_n);
  assume property (@(posedge clk) (job_beats0 != 0) && (job_beats1 != 0));
  assume property (@(posedge clk) !rvalid || (r_known && m_rready));
  assume property (@(posedge clk) !r_fire || (rdata == r_symbol));
  assume property (@(posedge clk) !flush || (flush_req && idle));

`ifdef PRS_WF_LIVE
  // BOUNDED WAIT
  // The decoder takes a beat on every cycle, nothing is flushed, and the port
  // returns a beat on every cycle on which one of its bursts is open, in any
  // ID order. A tagged beat must then leave within WAIT_BOUND cycles of its R
  // handshake.
  localparam integer WAIT_W = 7;
  reg [WAIT_W-1:0] first_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait <= {WAIT_W{1'b0}};
    end else if (u_env.first_state == 2'd2) begin
      first_wait <= first_wait + {{(WAIT_W - 1) {1'b0}}, !(&first_wait)};
    end else begin
      first_wait <= {WAIT_W{1'b0}};
    end
  end

  assume property (@(posedge clk) dec_ready && !flush_req);
  assume property (@(posedge clk) !(m_rready && (u_env.q_count != 0)) || rvalid);

`ifdef PRS_WF_WAIT_COVER
  // The bound is reached, so it is tight and the assumptions leave room for
  // the longest wait.
  c_wait_bound :
  cover property (@(posedge clk) rst_n && (first_wait == WAIT_BOUND - 1));
`else
  a_first_leaves :
  assert property (@(posedge clk) !rst_n || (first_wait < WAIT_BOUND));
`endif
`endif

`ifndef PRS_WF_NO_INVARIANTS
  // INVARIANTS
  wire first_queued;
  wire second_queued;

  `define WF_ROB dut.u_rob
  `define WF_ISSUE dut.u_issue
  `include "prs_wf_rob_invariants.svh"
  `undef WF_ROB
  `undef WF_ISSUE

  // The output queue holds drained beats in drain order, each tagged beat at
  // most once.
  wire [ 1:0] out_count = dut.u_out.prs_wf_count;
  wire [ 2:0] out_read = dut.u_out.u_queue.read_sel;
  wire [ 2:0] out_write = dut.u_out.u_queue.write_sel;
  wire [17:0] out_entries = dut.u_out.u_queue.entries;
  wire [ 2:0] out_read_next = {out_read[1:0], out_read[2]};
  wire [ 2:0] out_read_after = {out_read_next[1:0], out_read_next[2]};
  wire [ 1:0] out_read_index = out_read[1] ? 2'd1 : out_read[2] ? 2'd2 : 2'd0;
  wire [ 2:0] queued_first;
  wire [ 2:0] queued_second;
  wire [ 5:0] queued_place;

  genvar q;
  generate
    for (q = 0; q < 3; q = q + 1) begin : g_queue
      wire [1:0] place = (q >= out_read_index) ? (q - out_read_index) : (q + 3 - out_read_index);
      wire held = place < out_count;
      wire [1:0] data = out_entries[q*6+:2];
      wire [1:0] resp = out_entries[q*6+2+:2];

      assign queued_first[q] = held && (data == 2'd1);
      assign queued_second[q] = held && (data == 2'd2);
      assign queued_place[q*2+:2] = place;

      q_entry :
      assert property (@(posedge clk)
          !(rst_n && held) || ((data != 2'd3)
          && ((data != 2'd1) || ((first_state == 2'd2) && first_drained
          && (resp == {u_env.first_err, 1'b0})))
          && ((data != 2'd2) || ((second_state == 2'd2) && second_drained
          && (resp == {u_env.second_err, 1'b0})))));
    end
  endgenerate

  assign first_queued  = |queued_first;
  assign second_queued = |queued_second;
  wire [1:0] first_place = queued_first[1] ? queued_place[2+:2]
      : queued_first[2] ? queued_place[4+:2] : queued_place[0+:2];
  wire [1:0] second_place = queued_second[1] ? queued_place[2+:2]
      : queued_second[2] ? queued_place[4+:2] : queued_place[0+:2];

  q_pointers :
  assert property (@(posedge clk)
      !rst_n || (((out_read == 3'b001) || (out_read == 3'b010) || (out_read == 3'b100))
      && (out_write == ((out_count == 2'd1) ? out_read_next
      : (out_count == 2'd2) ? out_read_after : out_read))
      && (out_valid == (out_count != 2'd0))
      && ({1'b0, out_count} + {2'd0, dut.u_rob.prs_wf_rd_valid_s2} <= 3'd3)));

  q_unique :
  assert property (@(posedge clk)
      !rst_n || (((queued_first & (queued_first - 3'd1)) == 3'd0)
      && ((queued_second & (queued_second - 3'd1)) == 3'd0)));

  q_order :
  assert property (@(posedge clk)
      !rst_n || ((!second_queued || (first_state == 2'd3) || (first_queued && (first_place < second_place)))
      && !(rd_valid && rd_first && second_queued)
      && (!(rd_valid && rd_second) || (first_state == 2'd3) || first_queued)));
`endif

endmodule
