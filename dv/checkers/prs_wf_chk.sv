// Bound checker of the weight fetch ports.
module prs_wf_chk #(
    parameter integer ADDR_W      = 40,
    parameter integer SLOTS       = 32,
    parameter integer FLIGHT      = 16,
    parameter integer BURST_BEATS = 16,
    parameter integer IDS         = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              prs_wf_cmd_ready,
    input wire [       1:0] m_axi_w_arid,
    input wire [ADDR_W-1:0] m_axi_w_araddr,
    input wire [       7:0] m_axi_w_arlen,
    input wire [       2:0] m_axi_w_arsize,
    input wire [       1:0] m_axi_w_arburst,
    input wire              m_axi_w_arvalid,
    input wire              m_axi_w_arready,
    input wire [       1:0] m_axi_w_rid,
    input wire [     511:0] m_axi_w_rdata,
    /* verilator lint_off UNUSEDSIGNAL */  // the beat stream keeps only the error bit
    input wire [       1:0] m_axi_w_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam integer BOUNDARY_W = $clog2(BURST_BEATS);
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer ID_W = $clog2(IDS);
  localparam integer LAPS = SLOTS / IDS;
  localparam integer LAP_W = $clog2(LAPS);
  localparam integer POS_W = 32;
  localparam integer TRACK_RANGE = 64;  // four whole bursts
  localparam [7:0] BURST_LEN_END = BURST_BEATS[7:0];
  localparam [BOUNDARY_W:0] BOUNDARY_BEATS = BURST_BEATS[BOUNDARY_W:0];
  localparam [7:0] FLIGHT_MAX = FLIGHT[7:0];
  localparam [2:0] IDS_END = IDS[2:0];

  wire ar_fire = m_axi_w_arvalid && m_axi_w_arready;
  wire r_fire = m_axi_w_rvalid && m_axi_w_rready;
  wire out_fire = prs_wf_valid && prs_dec_wf_ready;
  wire [1:0] r_id = m_axi_w_rid;

  // RESET
  // These two sample rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_w_arvalid && !m_axi_w_rready && !prs_wf_valid && !prs_wf_cmd_ready);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_w_rready);
  /* verilator lint_on SYNCASYNCNET */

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

  // BURST LEGALITY
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arsize == 3'd6) && (m_axi_w_arburst == 2'b01));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arlen < BURST_LEN_END));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_araddr[5:0] == 6'd0));

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |->
      ({1'b0, m_axi_w_araddr[6+:BOUNDARY_W]} + m_axi_w_arlen[BOUNDARY_W:0] < BOUNDARY_BEATS));

  a_no_ar_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_seq_flush_req && !m_axi_w_arvalid) |=> !m_axi_w_arvalid || prs_seq_flush);

  // ID ORDER AND OUTSTANDING BURSTS
  reg [ID_W-1:0] ar_count;
  reg [7:0] outstanding;
  reg [7:0] id_outstanding[0:IDS-1];
  reg [7:0] id_beats[0:IDS-1];
  reg [7:0] id_len[0:IDS-1][0:LAPS-1];
  reg [LAP_W-1:0] id_head[0:IDS-1];
  reg [LAP_W-1:0] id_tail[0:IDS-1];
  wire [ID_W-1:0] ar_index = m_axi_w_arid[ID_W-1:0];
  wire [ID_W-1:0] r_index = r_id[ID_W-1:0];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count <= {ID_W{1'b0}};
      outstanding <= 8'd0;
      for (i = 0; i < IDS; i = i + 1) begin
        id_outstanding[i] <= 8'd0;
        id_beats[i] <= 8'd0;
        id_head[i] <= {LAP_W{1'b0}};
        id_tail[i] <= {LAP_W{1'b0}};
      end
    end else if (prs_seq_flush) begin
      ar_count <= {ID_W{1'b0}};
      outstanding <= 8'd0;
      for (i = 0; i < IDS; i = i + 1) begin
        id_outstanding[i] <= 8'd0;
        id_beats[i] <= 8'd0;
        id_head[i] <= {LAP_W{1'b0}};
        id_tail[i] <= {LAP_W{1'b0}};
      end
    end else begin
      if (ar_fire) begin
        ar_count <= ar_count + 1'b1;
        id_len[ar_index][id_tail[ar_index]] <= m_axi_w_arlen;
        id_tail[ar_index] <= id_tail[ar_index] + 1'b1;
      end
      if (r_fire) begin
        if (m_axi_w_rlast) begin
          id_beats[r_index] <= 8'd0;
          id_head[r_index]  <= id_head[r_index] + 1'b1;
        end else begin
          id_beats[r_index] <= id_beats[r_index] + 8'd1;
        end
      end
      outstanding <= outstanding + (ar_fire ? 8'd1 : 8'd0) - ((r_fire && m_axi_w_rlast) ? 8'd1 : 8'd0);
      for (i = 0; i < IDS; i = i + 1) begin
        id_outstanding[i] <= id_outstanding[i]
            + ((ar_fire && ar_index == i[ID_W-1:0]) ? 8'd1 : 8'd0)
            - ((r_fire && m_axi_w_rlast && r_index == i[ID_W-1:0]) ? 8'd1 : 8'd0);
      end
    end
  end

  a_id_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_w_arvalid |-> (m_axi_w_arid == {{(2 - ID_W) {1'b0}}, ar_count}));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= FLIGHT_MAX);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> ({1'b0, r_id} < IDS_END) && (id_outstanding[r_index] != 8'd0));

  a_rlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && id_outstanding[r_index] != 8'd0) |->
      (m_axi_w_rlast == (id_beats[r_index] == id_len[r_index][id_head[r_index]])));

  a_r_end_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_fire && !prs_seq_flush) |=> r_valid_s1 && (r_end_s1 == $past(
      m_axi_w_rlast
  )));

  a_idle_means_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_wf_idle |-> (outstanding == 8'd0) && !m_axi_w_arvalid);

  // TRACKED BEATS
  // Two beat positions in request order are followed from the R channel to
  // the beat stream, the same properties as the proof's two tagged beats.
  // Each must leave once, at its own position, after it was accepted, and
  // the first before the second. A new pair is drawn from the beats not yet
  // requested whenever the second leaves, so one run checks many pairs.
  reg [POS_W-1:0] issued_beats;
  reg [POS_W-1:0] accepted_beats;
  reg [POS_W-1:0] out_beats;
  reg [POS_W-1:0] burst_base[0:SLOTS-1];
  reg [SLOT_W-1:0] slot_count;
  reg [SLOT_W-1:0] id_slot[0:IDS-1][0:LAPS-1];
  reg [POS_W-1:0] first_pos;
  reg [POS_W-1:0] second_pos;
  reg first_seen;
  reg first_left;
  reg second_seen;
  reg [511:0] first_data;
  reg [511:0] second_data;
  reg first_err;
  reg second_err;
  wire [SLOT_W-1:0] r_slot = id_slot[r_index][id_head[r_index]];
  wire [POS_W-1:0] r_pos = burst_base[r_slot] + {{(POS_W - 8) {1'b0}}, id_beats[r_index]};
  wire r_known = r_fire && (id_outstanding[r_index] != 8'd0);
  wire out_first = out_fire && (out_beats == first_pos);
  wire out_second = out_fire && (out_beats == second_pos);
  reg [POS_W-1:0] draw_offset;
  reg [POS_W-1:0] draw_gap;
  wire [POS_W-1:0] draw_first = issued_beats + draw_offset;

  always @(posedge clk) begin
    draw_offset <= $urandom % TRACK_RANGE;
    draw_gap    <= 1 + ($urandom % TRACK_RANGE);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_beats <= {POS_W{1'b0}};
      accepted_beats <= {POS_W{1'b0}};
      out_beats <= {POS_W{1'b0}};
      slot_count <= {SLOT_W{1'b0}};
      first_pos <= $urandom % TRACK_RANGE;
      second_pos <= TRACK_RANGE + ($urandom % TRACK_RANGE);
      first_seen <= 1'b0;
      first_left <= 1'b0;
      second_seen <= 1'b0;
    end else if (prs_seq_flush) begin
      issued_beats <= {POS_W{1'b0}};
      accepted_beats <= {POS_W{1'b0}};
      out_beats <= {POS_W{1'b0}};
      slot_count <= {SLOT_W{1'b0}};
      first_pos <= draw_offset;
      second_pos <= draw_offset + draw_gap;
      first_seen <= 1'b0;
      first_left <= 1'b0;
      second_seen <= 1'b0;
    end else begin
      if (ar_fire) begin
        burst_base[slot_count] <= issued_beats;
        id_slot[ar_index][id_tail[ar_index]] <= slot_count;
        issued_beats <= issued_beats + {{(POS_W - 8) {1'b0}}, m_axi_w_arlen} + 1'b1;
        slot_count <= slot_count + 1'b1;
      end
      if (r_known) begin
        accepted_beats <= accepted_beats + 1'b1;
      end
      if (r_known && (r_pos == first_pos)) begin
        first_seen <= 1'b1;
        first_data <= m_axi_w_rdata;
        first_err  <= m_axi_w_rresp[1];
      end
      if (r_known && (r_pos == second_pos)) begin
        second_seen <= 1'b1;
        second_data <= m_axi_w_rdata;
        second_err  <= m_axi_w_rresp[1];
      end
      if (out_fire) begin
        out_beats <= out_beats + 1'b1;
      end
      if (out_first) begin
        first_left <= 1'b1;
      end
      if (out_second) begin
        first_pos   <= draw_first;
        second_pos  <= draw_first + draw_gap;
        first_seen  <= 1'b0;
        first_left  <= 1'b0;
        second_seen <= 1'b0;
      end
    end
  end

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_first |-> first_seen && !first_left && (prs_wf_data == first_data)
      && (prs_wf_resp == {first_err, 1'b0}));

  a_second_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_second |-> second_seen && (prs_wf_data == second_data)
      && (prs_wf_resp == {second_err, 1'b0}));

  a_request_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_second |-> first_left);

  a_nothing_unrequested :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (out_beats < issued_beats));

  a_nothing_unaccepted :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (out_beats < accepted_beats));

  c_pair_checked :
  cover property (@(posedge clk) disable iff (!rst_n) out_second && first_left);

endmodule

bind prs_wf prs_wf_chk #(
    .ADDR_W     (ADDR_W),
    .SLOTS      (SLOTS),
    .FLIGHT     (FLIGHT),
    .BURST_BEATS(BURST_BEATS),
    .IDS        (IDS)
) u_prs_wf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prs_wf_cmd_ready (prs_wf_cmd_ready),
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
