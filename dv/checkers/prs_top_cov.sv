// Cover points of the top-level test plan.
module prs_top_cov #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96,
    parameter integer JI_W    = 309
) (
    input wire              clk,
    input wire              rst_n,
    input wire              rst_sync_n,
    // register port
    input wire              s_axil_awvalid,
    input wire              s_axil_arvalid,
    // weight port
    input wire              m_axi_w_arvalid,
    input wire              m_axi_w_arready,
    input wire [       1:0] m_axi_w_arid,
    input wire              m_axi_w_rvalid,
    input wire              m_axi_w_rready,
    input wire [       1:0] m_axi_w_rid,
    input wire [       1:0] m_axi_w_rresp,
    input wire              m_axi_w_rlast,
    // data port
    input wire              m_axi_d_awvalid,
    input wire              m_axi_d_awready,
    input wire [       0:0] m_axi_d_awid,
    input wire              m_axi_d_bvalid,
    input wire              m_axi_d_bready,
    input wire [       0:0] m_axi_d_bid,
    input wire              m_axi_d_arvalid,
    input wire              m_axi_d_arready,
    input wire [       0:0] m_axi_d_arid,
    input wire              m_axi_d_rvalid,
    input wire              m_axi_d_rready,
    input wire [       0:0] m_axi_d_rid,
    input wire [       1:0] m_axi_d_rresp,
    input wire              m_axi_d_rlast,
    // sequencer
    input wire [2*JI_W-1:0] job_info,
    input wire [       1:0] slot_busy,
    input wire              success_end,
    input wire              oldest,
    input wire              err_set,
    input wire [       7:0] err_set_code,
    input wire              flush_req,
    // buffers and replay
    input wire [       1:0] dec_in_count,
    input wire              act_pass,
    input wire [       9:0] act_qbuf_used,
    input wire              lut_enter,
    input wire [       2:0] lut_read_pass
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ID_DEPTH = 16;  // bursts in flight on the weight port
  localparam integer ACT_ROOM = ((LANES / 3 == 32) ? 512 : 256) - 16;  // quantize beats before a read waits

  // COMPLETED JOBS
  wire [JI_W-1:0] done_info = oldest ? job_info[JI_W+:JI_W] : job_info[0+:JI_W];
  wire [3:0] done_batch = done_info[PRS_JI_BATCH+:4];
  wire [16:0] done_n = done_info[PRS_JI_N+:17];
  wire [15:0] done_k = done_info[PRS_JI_K+:16];
  wire [1:0] done_packing = done_info[PRS_JI_PACK+:2];
  wire [1:0] done_scale = done_info[PRS_JI_SMODE+:2];
  /* verilator lint_off UNUSEDSIGNAL */  // addresses, strides, flags and tag
  wire unused_info = |done_info;
  /* verilator lint_on UNUSEDSIGNAL */

  // The N field keeps 17 bits, so 65,536 rows read as bit 16 alone.
  wire n_max = (done_n == 17'h10000);
  wire k_max = (done_k == 16'h8000);

  c_pack_two_bit :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_packing == PRS_PACK_2BIT));
  c_pack_five_trit :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_packing == PRS_PACK_5T));
  c_pack_three_of_four :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_packing == PRS_PACK_3OF4));

  c_scale_tensor :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_scale == PRS_SCALE_TENSOR));
  c_scale_row :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_scale == PRS_SCALE_ROW));
  c_scale_group :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_scale == PRS_SCALE_GROUP));

  c_batch_one :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_batch == 4'd1));
  c_batch_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      success_end && (done_batch > 4'd1) && (done_batch < 4'd8));
  c_batch_eight :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_batch == 4'd8));

  c_k_min :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_k == 16'd128));
  c_k_middle :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_k > 16'd128) && !k_max);
  c_k_max :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && k_max);

  c_n_min :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_n == 17'd1));
  c_n_middle :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && (done_n > 17'd1) && !n_max);
  c_n_max :
  cover property (@(posedge clk) disable iff (!rst_n) success_end && n_max);

  // ERROR CODES
  // Sampled where ERR_CODE is set, which also covers code 0x31, whose record
  // is never written.
  wire [7:0] code = err_set_code;

  c_error_desc_read :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_DESC_READ));
  c_error_batch :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_BATCH));
  c_error_n :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_N));
  c_error_k :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_K));
  c_error_batch_k :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_BK));
  c_error_packing :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_PACKING));
  c_error_scale :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_SCALE));
  c_error_flags :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_FLAGS));
  c_error_w_addr :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_ADDR));
  c_error_w_len :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_LEN));
  c_error_x_addr :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_X_ADDR));
  c_error_x_stride :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_X_STRIDE));
  c_error_y_addr :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_Y_ADDR));
  c_error_y_stride :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_Y_STRIDE));
  c_error_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_RESERVED));
  c_error_x_read :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_X_READ));
  c_error_x_nonfinite :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_X_NONFINITE));
  c_error_w_read :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_READ));
  c_error_w_code :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_CODE));
  c_error_w_short :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_SHORT));
  c_error_w_long :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_LONG));
  c_error_w_scale :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_SCALE));
  c_error_y_write :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_Y_WRITE));
  c_error_rec_write :
  cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_REC_WRITE));

  generate
    if (BUILD_R != 0) begin : g_residual_errors
      c_error_w_res_index :
      cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_RES_INDEX));
      c_error_w_res_nan :
      cover property (@(posedge clk) disable iff (!rst_n) err_set && (code == PRS_ERR_W_RES_NAN));
    end
  endgenerate

  // WEIGHT BURSTS IN FLIGHT
  // Each ID keeps the issue numbers of its bursts in order. A beat is
  // reordered when another ID holds a burst issued before the head of its own.
  wire w_ar = m_axi_w_arvalid && m_axi_w_arready;
  wire w_r = m_axi_w_rvalid && m_axi_w_rready;
  wire w_r_end = w_r && m_axi_w_rlast;

  reg [5:0] issue_number;
  reg [5:0] id_queue[0:3][0:ID_DEPTH-1];
  reg [3:0] id_write[0:3];
  reg [3:0] id_read[0:3];
  reg [4:0] id_count[0:3];
  reg [4:0] w_out;
  reg w_error;  // an error response came back since reset
  reg mid_burst;
  reg [1:0] burst_id;

  integer id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_number <= 6'd0;
      w_out        <= 5'd0;
      w_error      <= 1'b0;
      mid_burst    <= 1'b0;
      burst_id     <= 2'd0;
      for (id = 0; id < 4; id = id + 1) begin
        id_write[id] <= 4'd0;
        id_read[id]  <= 4'd0;
        id_count[id] <= 5'd0;
      end
    end else begin
      if (w_ar) begin
        id_queue[m_axi_w_arid][id_write[m_axi_w_arid]] <= issue_number;
        id_write[m_axi_w_arid] <= id_write[m_axi_w_arid] + 4'd1;
        issue_number <= issue_number + 6'd1;
      end
      if (w_r_end) begin
        id_read[m_axi_w_rid] <= id_read[m_axi_w_rid] + 4'd1;
      end
      for (id = 0; id < 4; id = id + 1) begin
        id_count[id] <= id_count[id] + 5'((w_ar && (m_axi_w_arid == 2'(id))) ? 1 : 0)
            - 5'((w_r_end && (m_axi_w_rid == 2'(id))) ? 1 : 0);
      end
      w_out <= w_out + 5'(w_ar ? 1 : 0) - 5'(w_r_end ? 1 : 0);
      if (w_r && ((m_axi_w_rresp == 2'b10) || (m_axi_w_rresp == 2'b11))) begin
        w_error <= 1'b1;
      end
      if (w_r) begin
        mid_burst <= !m_axi_w_rlast;
        burst_id  <= m_axi_w_rid;
      end
    end
  end

  wire [5:0] head_number[0:3];
  wire [3:0] older_head;

  genvar other;
  generate
    for (other = 0; other < 4; other = other + 1) begin : g_id
      wire [5:0] age = head_number[m_axi_w_rid] - head_number[other];
      assign head_number[other] = id_queue[other][id_read[other]];
      assign older_head[other] = (other != m_axi_w_rid) && (id_count[other] != 5'd0) &&
          (age != 6'd0) && !age[5];
    end
  endgenerate

  c_weight_reordered :
  cover property (@(posedge clk) disable iff (!rst_n) w_r && (|older_head));
  c_weight_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) w_r && mid_burst && (m_axi_w_rid != burst_id));
  c_weight_sixteen_out :
  cover property (@(posedge clk) disable iff (!rst_n) w_out == 5'(ID_DEPTH));

  // DATA PORT TRANSFERS IN FLIGHT
  // ID 1 carries the activation reads and the output writes.
  reg [7:0] writes_out;
  reg [7:0] act_reads_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out    <= 8'd0;
      act_reads_out <= 8'd0;
    end else begin
      writes_out <= writes_out + 8'((m_axi_d_awvalid && m_axi_d_awready && m_axi_d_awid[0]) ? 1 : 0)
          - 8'((m_axi_d_bvalid && m_axi_d_bready && m_axi_d_bid[0]) ? 1 : 0);
      act_reads_out <= act_reads_out
          + 8'((m_axi_d_arvalid && m_axi_d_arready && m_axi_d_arid[0]) ? 1 : 0)
          - 8'((m_axi_d_rvalid && m_axi_d_rready && m_axi_d_rlast && m_axi_d_rid[0]) ? 1 : 0);
    end
  end

  // FULL BUFFERS
  // The activation fetch reserves room in the quantize buffer for every read,
  // so that buffer counts as full when a quantize read waits for room.
  wire dec_full = (dec_in_count == 2'd2);
  wire act_full = act_pass && (act_qbuf_used > 10'(ACT_ROOM));
  wire act_read_error = m_axi_d_rvalid && m_axi_d_rready && m_axi_d_rid[0] &&
      ((m_axi_d_rresp == 2'b10) || (m_axi_d_rresp == 2'b11));

  c_dec_input_full :
  cover property (@(posedge clk) disable iff (!rst_n) dec_full);
  c_act_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) act_full);
  c_abort_full_buffers :
  cover property (@(posedge clk) disable iff (!rst_n) act_read_error && dec_full && act_full);

  // TILE REPLAY
  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) lut_enter && (lut_read_pass != 3'd0));
  c_replay_eighth_token :
  cover property (@(posedge clk) disable iff (!rst_n) lut_enter && (lut_read_pass == 3'd7));

  // RESET POINTS
  // The state a reset meets is taken from the cycle before rst_n is first seen
  // low, because the asynchronous reset has cleared it by the next edge. The
  // first reset of a run starts from random state and is not counted.
  reg armed;
  reg rst_n_before;
  reg idle_before;
  reg busy_before;
  reg [4:0] w_out_before;
  reg w_error_before;
  reg writes_before;
  reg act_reads_before;
  reg flush_before;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
    rst_n_before <= rst_n;
    busy_before <= |slot_busy;
    idle_before      <= !(|slot_busy) && (w_out == 5'd0) && (writes_out == 8'd0) &&
        (act_reads_out == 8'd0) && !flush_req;
    w_out_before <= w_out;
    w_error_before <= w_error;
    writes_before <= (writes_out != 8'd0);
    act_reads_before <= (act_reads_out != 8'd0);
    flush_before <= flush_req;
  end

  wire reset_event = armed && rst_n_before && !rst_n;

  c_reset_idle :
  cover property (@(posedge clk) reset_event && idle_before);
  c_reset_bursts_out :
  cover property (@(posedge clk) reset_event && busy_before && (w_out_before != 5'd0));
  c_reset_sixteen_bursts :
  cover property (@(posedge clk) reset_event && (w_out_before == 5'(ID_DEPTH)));
  c_reset_writes_out :
  cover property (@(posedge clk) reset_event && writes_before);
  c_reset_act_reads :
  cover property (@(posedge clk) reset_event && act_reads_before);
  c_reset_weight_error :
  cover property (@(posedge clk) reset_event && w_error_before && (w_out_before != 5'd0));
  c_reset_error_drain :
  cover property (@(posedge clk) reset_event && flush_before);

  // A register request may arrive while the synchronizer still holds the block.
  c_reset_first_access :
  cover property (@(posedge clk) armed && rst_n && !rst_sync_n && (s_axil_awvalid || s_axil_arvalid));

endmodule

bind prs_top prs_top_cov #(
    .BUILD_R(BUILD_R),
    .LANES  (LANES),
    .JI_W   (PRS_JI_W)
) u_prs_top_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_arvalid (s_axil_arvalid),
    .m_axi_w_arvalid(m_axi_w_arvalid),
    .m_axi_w_arready(m_axi_w_arready),
    .m_axi_w_arid   (m_axi_w_arid),
    .m_axi_w_rvalid (m_axi_w_rvalid),
    .m_axi_w_rready (m_axi_w_rready),
    .m_axi_w_rid    (m_axi_w_rid),
    .m_axi_w_rresp  (m_axi_w_rresp),
    .m_axi_w_rlast  (m_axi_w_rlast),
    .m_axi_d_awvalid(m_axi_d_awvalid),
    .m_axi_d_awready(m_axi_d_awready),
    .m_axi_d_awid   (m_axi_d_awid),
    .m_axi_d_bvalid (m_axi_d_bvalid),
    .m_axi_d_bready (m_axi_d_bready),
    .m_axi_d_bid    (m_axi_d_bid),
    .m_axi_d_arvalid(m_axi_d_arvalid),
    .m_axi_d_arready(m_axi_d_arready),
    .m_axi_d_arid   (m_axi_d_arid),
    .m_axi_d_rvalid (m_axi_d_rvalid),
    .m_axi_d_rready (m_axi_d_rready),
    .m_axi_d_rid    (m_axi_d_rid),
    .m_axi_d_rresp  (m_axi_d_rresp),
    .m_axi_d_rlast  (m_axi_d_rlast),
    .job_info       (prs_seq_job_info),
    .slot_busy      (u_seq.slot_busy),
    .success_end    (u_seq.u_done.success_end),
    .oldest         (u_seq.u_done.oldest),
    .err_set        (u_seq.u_done.err_set),
    .err_set_code   (u_seq.u_done.err_set_code),
    .flush_req      (prs_seq_flush_req),
    .dec_in_count   (u_dec.in_count),
    .act_pass       (u_act.u_fetch.pass_r),
    .act_qbuf_used  (u_act.u_fetch.qbuf_used_r),
    .lut_enter      (u_lut.u_ctrl.enter),
    .lut_read_pass  (u_lut.u_ctrl.read_pass)
);
