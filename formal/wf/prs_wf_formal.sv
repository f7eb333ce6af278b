// Formal harness of the weight fetch: AXI read memory and one tracked beat.
module prs_wf_formal #(
    parameter integer SLOTS       = 4,
    parameter integer FLIGHT      = 2,
    parameter integer BURST_BEATS = 2,
    parameter integer IDS         = 2,
    parameter integer MAX_BEATS   = 6,
    parameter integer POS_W       = 6,
    parameter integer ADDR_W      = 12,
    parameter integer DATA_SEEN_W = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   cmd_valid,
    input wire                   cmd_slot,
    input wire                   arready,
    input wire                   rvalid,
    input wire [            1:0] rid,
    input wire [DATA_SEEN_W-1:0] rdata_low,
    input wire [            1:0] rresp,
    input wire                   dec_ready,
    input wire                   flush_req,
    input wire                   flush,

    // held constant by assumption, because read_slang drops the anyconst attribute
    input wire [ADDR_W-7:0] job_beat_addr0,
    input wire [ADDR_W-7:0] job_beat_addr1,
    input wire [       2:0] job_beats0,
    input wire [       2:0] job_beats1,
    input wire [ POS_W-1:0] track_pos
);

  localparam integer JI_W = 309;
  localparam integer JI_W_ADDR = 45;
  localparam integer JI_W_LEN = 85;
  localparam integer LAPS = SLOTS / IDS;

  // The proof builds a narrow data path. Any misplaced beat can still carry a
  // value of its own, which is all the tracked-beat check needs.
  wire [DATA_SEEN_W-1:0] rdata = rdata_low;

  // JOB RECORDS
  wire [JI_W-1:0] job_record0 = {
    {(JI_W - JI_W_LEN - 32) {1'b0}},
    {23'd0, job_beats0, 6'd0},
    {(40 - ADDR_W) {1'b0}},
    job_beat_addr0,
    6'd0,
    {JI_W_ADDR{1'b0}}
  };
  wire [JI_W-1:0] job_record1 = {
    {(JI_W - JI_W_LEN - 32) {1'b0}},
    {23'd0, job_beats1, 6'd0},
    {(40 - ADDR_W) {1'b0}},
    job_beat_addr1,
    6'd0,
    {JI_W_ADDR{1'b0}}
  };
  wire [2*JI_W-1:0] job_info = {job_record1, job_record0};

  // DESIGN
  wire [1:0] m_arid;
  wire [ADDR_W-1:0] m_araddr;
  wire [7:0] m_arlen;
  wire [2:0] m_arsize;
  wire [1:0] m_arburst;
  wire m_arvalid;
  wire m_rready;
  wire cmd_ready;
  wire out_valid;
  wire [DATA_SEEN_W-1:0] out_data;
  wire [1:0] out_resp;
  wire out_last;
  wire out_slot;
  wire idle;
  reg [7:0] r_beat[0:IDS-1];
  reg [7:0] q_len[0:IDS-1][0:LAPS-1];
  reg [POS_W-1:0] q_base[0:IDS-1][0:LAPS-1];
  reg [1:0] q_head[0:IDS-1];
  reg [2:0] q_count[0:IDS-1];
  wire r_id_ok = (rid < IDS);
  wire [0:0] r_idx = rid[0];
  wire r_has = r_id_ok && (q_count[r_idx] != 0);
  wire rlast = r_has && (r_beat[r_idx] == q_len[r_idx][q_head[r_idx]%LAPS]);

  prs_wf #(
      .ADDR_W     (ADDR_W),
      .SLOTS      (SLOTS),
      .FLIGHT     (FLIGHT),
      .BURST_BEATS(BURST_BEATS),
      .IDS        (IDS),
      .DATA_W     (DATA_SEEN_W)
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

  // ENVIRONMENT
  reg init_done = 1'b0;
  reg [POS_W-1:0] issued;
  reg [POS_W-1:0] received;
  reg [POS_W-1:0] emitted;
  reg track_seen;
  reg [3:0] bursts;
  reg reused;
  reg [POS_W-1:0] reuse_base;
  reg [DATA_SEEN_W-1:0] track_data;
  reg [1:0] track_resp;
  wire ar_fire = m_arvalid && arready;
  wire r_fire = rvalid && m_rready;
  wire out_fire = out_valid && dec_ready;
  wire [0:0] ar_idx = m_arid[0];
  wire [POS_W-1:0] r_pos = q_base[r_idx][q_head[r_idx]%LAPS] + r_beat[r_idx][POS_W-1:0];
  integer i;

  reg [2*(ADDR_W-6)+6+POS_W-1:0] held;
  wire [2*(ADDR_W-6)+6+POS_W-1:0] held_now = {
    job_beat_addr0, job_beat_addr1, job_beats0, job_beats1, track_pos
  };

  always @(posedge clk) begin
    init_done <= 1'b1;
    held <= held_now;
  end

  assume property (@(posedge clk) !init_done || (held_now == held));

  assume property (@(posedge clk) init_done == rst_n);
  assume property (@(posedge clk) (job_beats0 != 0) && (job_beats0 <= MAX_BEATS));
  assume property (@(posedge clk) (job_beats1 != 0) && (job_beats1 <= MAX_BEATS));
  assume property (@(posedge clk) !rvalid || (r_has && m_rready));
  assume property (@(posedge clk) !flush || (flush_req && idle));

`ifdef PRS_WF_FORMAL_NO_FLUSH
  // Without the flush the same depth reaches further into slot reuse.
  assume property (@(posedge clk) !flush_req);
`endif

  // Positions count from reset or flush and stay below the counter range.
  assume property (@(posedge clk) issued < (1 << POS_W) - 2 * BURST_BEATS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= 0;
      received <= 0;
      emitted <= 0;
      track_seen <= 1'b0;
      bursts <= 0;
      reused <= 1'b0;
      for (i = 0; i < IDS; i = i + 1) begin
        r_beat[i]  <= 0;
        q_head[i]  <= 0;
        q_count[i] <= 0;
      end
    end else if (flush) begin
      issued <= 0;
      received <= 0;
      emitted <= 0;
      track_seen <= 1'b0;
      bursts <= 0;
      reused <= 1'b0;
      for (i = 0; i < IDS; i = i + 1) begin
        r_beat[i]  <= 0;
        q_head[i]  <= 0;
        q_count[i] <= 0;
      end
    end else begin
      if (ar_fire) begin
        q_len[ar_idx][(q_head[ar_idx]+q_count[ar_idx])%LAPS] <= m_arlen;
        q_base[ar_idx][(q_head[ar_idx]+q_count[ar_idx])%LAPS] <= issued;
        issued <= issued + m_arlen[POS_W-1:0] + 1'b1;
        bursts <= bursts + (bursts != 4'd15);
        if (bursts == SLOTS) begin
          reused <= 1'b1;
          reuse_base <= issued;
        end
      end
      if (r_fire) begin
        received <= received + 1'b1;
        if (r_pos == track_pos) begin
          track_seen <= 1'b1;
          track_data <= rdata;
          track_resp <= rresp;
        end
        if (rlast) begin
          r_beat[r_idx] <= 0;
          q_head[r_idx] <= (q_head[r_idx] + 1) % LAPS;
        end else begin
          r_beat[r_idx] <= r_beat[r_idx] + 1'b1;
        end
      end
      for (i = 0; i < IDS; i = i + 1) begin
        q_count[i] <= q_count[i] + ((ar_fire && ar_idx == i) ? 3'd1 : 3'd0)
            - ((r_fire && rlast && r_idx == i) ? 3'd1 : 3'd0);
      end
      if (out_fire) begin
        emitted <= emitted + 1'b1;
      end
    end
  end

  // NOTHING LOST, DUPLICATED OR REORDERED
  a_tracked_beat :
  assert property (@(posedge clk)
      !(rst_n && !flush && out_fire && emitted == track_pos)
      || (track_seen && out_data == track_data && out_resp == {track_resp[1], 1'b0}));

  a_no_beat_from_nowhere :
  assert property (@(posedge clk) !rst_n || (emitted <= received));

  a_idle_quiet :
  assert property (@(posedge clk)
      !(rst_n && idle) || (!m_arvalid && q_count[0] == 0 && q_count[1] == 0));

  // SLOT REUSE
  // The first beat of the first burst placed in a slot used before.
  c_reused_slot_drained :
  cover property (@(posedge clk) rst_n && !flush && reused && out_fire && emitted == reuse_base);

  a_outstanding_bound :
  assert property (@(posedge clk) !rst_n || (q_count[0] + q_count[1] <= FLIGHT));

endmodule
