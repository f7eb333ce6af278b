// Bound checker of the weight fetch ports.
module prs_wf_chk #(
    parameter integer ADDR_W      = 40,
    parameter integer SLOTS       = 16,
    parameter integer BURST_BEATS = 16,
    parameter integer IDS         = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              prs_seq_wf_valid,
    input wire              prs_wf_cmd_ready,
    input wire              prs_seq_wf_slot,
    input wire [       1:0] m_axi_w_arid,
    input wire [ADDR_W-1:0] m_axi_w_araddr,
    input wire [       7:0] m_axi_w_arlen,
    input wire [       2:0] m_axi_w_arsize,
    input wire [       1:0] m_axi_w_arburst,
    input wire              m_axi_w_arvalid,
    input wire              m_axi_w_arready,
    input wire [       1:0] m_axi_w_rid,
    input wire [     511:0] m_axi_w_rdata,
    input wire [       1:0] m_axi_w_rresp,
    input wire              m_axi_w_rlast,
    input wire              m_axi_w_rvalid,
    input wire              m_axi_w_rready,
    input wire              prs_wf_valid,
    input wire              prs_dec_wf_ready,
    input wire [     511:0] prs_wf_data,
    input wire [       1:0] prs_wf_resp,
    input wire              prs_wf_last,
    input wire              prs_wf_slot,
    input wire              prs_seq_flush_req,
    input wire              prs_seq_flush,
    input wire              prs_wf_idle,
    input wire              r_valid_s1,
    input wire              r_end_s1
);

  localparam integer BOUNDARY_BEATS_W = $clog2(BURST_BEATS);
  localparam integer LAPS = SLOTS / IDS;
  localparam integer POS_W = 32;

  wire ar_fire = m_axi_w_arvalid && m_axi_w_arready;
  wire r_fire = m_axi_w_rvalid && m_axi_w_rready;
  wire out_fire = prs_wf_valid && prs_dec_wf_ready;
  wire [1:0] r_id = m_axi_w_rid;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_w_arvalid && !m_axi_w_rready && !prs_wf_valid && !prs_wf_cmd_ready);

  // HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_w_arvalid && !m_axi_w_arready) |=>
      (m_axi_w_arvalid && $stable(
      m_axi_w_araddr
  ) && $stable(
      m_axi_w_arlen
  ) && $stable(
      m_axi_w_arid
  )));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_wf_valid && !prs_dec_wf_ready && !prs_seq_flush) |=>
      (prs_wf_valid && $stable(
      prs_wf_data
  ) && $stable(
      prs_wf_resp
  ) && $stable(
      prs_wf_last
  ) && $stable(
      prs_wf_slot
  )));

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_w_rready);

  // BURST LEGALITY
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arsize == 3'd6) && (m_axi_w_arburst == 2'b01));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arlen < BURST_BEATS));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_araddr[5:0] == 6'd0));

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |->
      ({1'b0, m_axi_w_araddr[6+:BOUNDARY_BEATS_W]} + m_axi_w_arlen[BOUNDARY_BEATS_W:0]
       < BURST_BEATS));

  a_no_ar_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_seq_flush_req && !m_axi_w_arvalid) |=> !m_axi_w_arvalid || prs_seq_flush);

  // ID ORDER AND OUTSTANDING BURSTS
  reg [7:0] ar_count;
  reg [7:0] outstanding;
  reg [7:0] id_outstanding[0:3];
  reg [7:0] id_beats[0:3];
  reg [7:0] id_len[0:3][0:LAPS-1];
  reg [7:0] id_head[0:3];
  reg [7:0] id_tail[0:3];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || prs_seq_flush) begin
      ar_count <= 8'd0;
      outstanding <= 8'd0;
      for (i = 0; i < 4; i = i + 1) begin
        id_outstanding[i] <= 8'd0;
        id_beats[i] <= 8'd0;
        id_head[i] <= 8'd0;
        id_tail[i] <= 8'd0;
      end
    end else begin
      if (ar_fire) begin
        ar_count <= ar_count + 8'd1;
        id_len[m_axi_w_arid][id_tail[m_axi_w_arid]%LAPS] <= m_axi_w_arlen;
        id_tail[m_axi_w_arid] <= id_tail[m_axi_w_arid] + 8'd1;
      end
      if (r_fire) begin
        if (m_axi_w_rlast) begin
          id_beats[r_id] <= 8'd0;
          id_head[r_id]  <= id_head[r_id] + 8'd1;
        end else begin
          id_beats[r_id] <= id_beats[r_id] + 8'd1;
        end
      end
      outstanding <= outstanding + (ar_fire ? 8'd1 : 8'd0) - ((r_fire && m_axi_w_rlast) ? 8'd1 : 8'd0);
      for (i = 0; i < 4; i = i + 1) begin
        id_outstanding[i] <= id_outstanding[i]
            + ((ar_fire && m_axi_w_arid == i) ? 8'd1 : 8'd0)
            - ((r_fire && m_axi_w_rlast && r_id == i) ? 8'd1 : 8'd0);
      end
    end
  end

  a_id_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arid == ar_count % IDS));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SLOTS);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> (id_outstanding[r_id] != 8'd0));

  a_rlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && id_outstanding[r_id] != 8'd0) |->
      (m_axi_w_rlast == (id_beats[r_id] == id_len[r_id][id_head[r_id]%LAPS])));

  a_r_end_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && !prs_seq_flush) |=> r_valid_s1 && (r_end_s1 == $past(
      m_axi_w_rlast
  )));

  a_idle_means_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_wf_idle |-> (outstanding == 8'd0) && !m_axi_w_arvalid);

  // TRACKED BEAT
  // One beat position, drawn at random per run, is followed from the R
  // channel to the beat stream and must come out at its own position.
  reg [POS_W-1:0] track_pos;
  reg [POS_W-1:0] issued_beats;
  reg [POS_W-1:0] out_beats;
  reg [POS_W-1:0] burst_base[0:SLOTS-1];
  reg [7:0] slot_count;
  reg [7:0] id_slot[0:3][0:LAPS-1];
  reg track_seen;
  reg [511:0] track_data;
  reg [1:0] track_resp;
  wire [7:0] r_slot = id_slot[r_id][id_head[r_id]%LAPS];
  wire [POS_W-1:0] r_pos = burst_base[r_slot] + id_beats[r_id];

  initial begin
    track_pos = $urandom % 64;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || prs_seq_flush) begin
      issued_beats <= {POS_W{1'b0}};
      out_beats <= {POS_W{1'b0}};
      slot_count <= 8'd0;
      track_seen <= 1'b0;
    end else begin
      if (ar_fire) begin
        burst_base[slot_count%SLOTS] <= issued_beats;
        id_slot[m_axi_w_arid][id_tail[m_axi_w_arid]%LAPS] <= slot_count % SLOTS;
        issued_beats <= issued_beats + m_axi_w_arlen + 1;
        slot_count <= slot_count + 8'd1;
      end
      if (r_fire && id_outstanding[r_id] != 8'd0 && r_pos == track_pos) begin
        track_seen <= 1'b1;
        track_data <= m_axi_w_rdata;
        track_resp <= m_axi_w_rresp;
      end
      if (out_fire) begin
        out_beats <= out_beats + 1;
      end
    end
  end

  a_tracked_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_fire && out_beats == track_pos) |->
      track_seen && (prs_wf_data == track_data) && (prs_wf_resp == track_resp));

  a_no_output_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) out_beats <= issued_beats);

endmodule

bind prs_wf prs_wf_chk #(
    .ADDR_W     (ADDR_W),
    .SLOTS      (SLOTS),
    .BURST_BEATS(BURST_BEATS),
    .IDS        (IDS)
) u_prs_wf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prs_seq_wf_valid (prs_seq_wf_valid),
    .prs_wf_cmd_ready (prs_wf_cmd_ready),
    .prs_seq_wf_slot  (prs_seq_wf_slot),
    .m_axi_w_arid     (m_axi_w_arid),
    .m_axi_w_araddr   (m_axi_w_araddr),
    .m_axi_w_arlen    (m_axi_w_arlen),
    .m_axi_w_arsize   (m_axi_w_arsize),
    .m_axi_w_arburst  (m_axi_w_arburst),
    .m_axi_w_arvalid  (m_axi_w_arvalid),
    .m_axi_w_arready  (m_axi_w_arready),
    .m_axi_w_rid      (m_axi_w_rid),
    .m_axi_w_rdata    (m_axi_w_rdata),
    .m_axi_w_rresp    (m_axi_w_rresp),
    .m_axi_w_rlast    (m_axi_w_rlast),
    .m_axi_w_rvalid   (m_axi_w_rvalid),
    .m_axi_w_rready   (m_axi_w_rready),
    .prs_wf_valid     (prs_wf_valid),
    .prs_dec_wf_ready (prs_dec_wf_ready),
    .prs_wf_data      (prs_wf_data),
    .prs_wf_resp      (prs_wf_resp),
    .prs_wf_last      (prs_wf_last),
    .prs_wf_slot      (prs_wf_slot),
    .prs_seq_flush_req(prs_seq_flush_req),
    .prs_seq_flush    (prs_seq_flush),
    .prs_wf_idle      (prs_wf_idle),
    .r_valid_s1       (u_rob.prs_wf_r_valid_s1),
    .r_end_s1         (u_rob.prs_wf_r_end_s1)
);
