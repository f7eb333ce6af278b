// Dequantize and write-back unit.
module prs_dq #(
    parameter integer BUILD_R = 0,
    parameter integer ADDR_W  = 40,
    parameter integer LANES   = 96
) (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_tc_dq_valid,
    prs_dq_tc_ready,
    prs_seq_tc_dq,
    prs_act_absmax,
    prs_dec_sc_valid,
    prs_dq_sc_ready,
    prs_dec_sc_data,
    prs_lut_sp_valid,
    prs_lut_sp_mask,
    prs_lut_sp_value,
    prs_lut_sp_row,
    prs_lut_sp_token,
    prs_lut_sp_end,
    prs_dq_credit,
    prs_seq_commit,
    prs_dq_aw_valid,
    prs_seq_dq_aw_ready,
    prs_dq_aw_addr,
    prs_dq_aw_len,
    prs_dq_w_valid,
    prs_seq_dq_w_ready,
    prs_dq_w_data,
    prs_dq_w_strb,
    prs_dq_w_last,
    prs_seq_dq_b_valid,
    prs_seq_dq_b_resp,
    prs_dq_st_valid,
    prs_dq_st_slot,
    prs_dq_st_code,
    prs_dq_st_loc,
    prs_seq_flush_req,
    prs_seq_flush,
    prs_dq_idle
);

  // The shared tables are included whole, so most entries go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = (BUILD_R != 0) ? PRS_ACC_W_R : PRS_ACC_W_D;
  // With 24 lanes the array sends a quarter of the bundles a 96-lane array
  // does, so the datapath takes one span per cycle instead of three.
  localparam integer SPANS = (LANES < 96) ? 1 : 3;

  // PORTS
  input wire clk;
  input wire rst_n;
  // job records and tile commands
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;  // only the output fields are read
  /* verilator lint_on UNUSEDSIGNAL */
  input wire prs_seq_tc_dq_valid;
  output wire prs_dq_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_dq;
  input wire [2*PRS_MAX_BATCH*PRS_DQ_BF16_W-1:0] prs_act_absmax;
  // scale beats
  input wire prs_dec_sc_valid;
  output wire prs_dq_sc_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_sc_data;
  // span bundles
  input wire prs_lut_sp_valid;
  input wire [2:0] prs_lut_sp_mask;
  input wire [3*ACC_W-1:0] prs_lut_sp_value;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [23:0] prs_lut_sp_row;  // the row block is known from the tile
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2:0] prs_lut_sp_token;
  input wire prs_lut_sp_end;
  output reg prs_dq_credit;
  // commits and output writes
  input wire prs_seq_commit;
  output wire prs_dq_aw_valid;
  input wire prs_seq_dq_aw_ready;
  output wire [ADDR_W-1:0] prs_dq_aw_addr;
  output wire [7:0] prs_dq_aw_len;
  output wire prs_dq_w_valid;
  input wire prs_seq_dq_w_ready;
  output wire [PRS_BEAT_W-1:0] prs_dq_w_data;
  output wire [PRS_BEAT_BYTES-1:0] prs_dq_w_strb;
  output wire prs_dq_w_last;
  input wire prs_seq_dq_b_valid;
  input wire [1:0] prs_seq_dq_b_resp;
  // status and flush
  output wire prs_dq_st_valid;
  output wire prs_dq_st_slot;
  output wire [7:0] prs_dq_st_code;
  output wire [ADDR_W-1:0] prs_dq_st_loc;
  input wire prs_seq_flush_req;
  input wire prs_seq_flush;
  output wire prs_dq_idle;

  localparam integer BUNDLE_W = 3 + 3 * ACC_W + 8 + 3 + 1;
  // The array sends the bundles of a 24-lane pass in its last quarter, one a
  // cycle, so the queue holds what the datapath has not yet taken.
  localparam integer BUNDLE_DEPTH = 256;
  localparam integer BUNDLE_CNT_W = 9;
  localparam integer OWED_W = 5;
  localparam integer TC_SLOTS = 4;
  localparam integer TC_PTR_W = 3;  // two index bits and a wrap bit
  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_FILL = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;
  localparam [1:0] HALF_WRITE = 2'd3;

  wire clear = prs_seq_flush;

  // READY GATING
  // Readies stay low until the first cycle after reset.
  reg  running;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // TILE COMMAND RING
  wire [PRS_TC_W-1:0] tc_ring[0:TC_SLOTS-1];
  reg [TC_PTR_W-1:0] tc_wr_ptr;
  reg [TC_PTR_W-1:0] tc_sc_ptr;
  reg [TC_PTR_W-1:0] tc_pr_ptr;

  wire [TC_PTR_W-1:0] tc_used = tc_wr_ptr - tc_pr_ptr;
  assign prs_dq_tc_ready = running & (tc_used != TC_SLOTS[TC_PTR_W-1:0]);
  wire tc_push = prs_seq_tc_dq_valid & prs_dq_tc_ready;

  // The free entry at the write pointer loads on every cycle the ring is
  // ready, so its clock gate is enabled from flops alone. Nothing reads an
  // entry before its push.
  genvar e;
  generate
    for (e = 0; e < TC_SLOTS; e = e + 1) begin : g_tc_entry
      prs_gated_reg #(
          .WIDTH(PRS_TC_W)
      ) u_entry (
          .clk (clk),
          .load(prs_dq_tc_ready & (tc_wr_ptr[1:0] == e)),
          .d   (prs_seq_tc_dq),
          .q   (tc_ring[e])
      );
    end
  endgenerate

  // SCALE BEATS
  // Two beats are held, so a beat can be taken in every cycle.
  wire sc_valid;
  wire [1:0] sc_count;
  wire [PRS_BEAT_W-1:0] sc_data;
  wire sc_pop;

  assign prs_dq_sc_ready = running & (sc_count != 2'd2);
  wire sc_push = prs_dec_sc_valid & prs_dq_sc_ready;

  prs_gated_fifo #(
      .WIDTH  (PRS_BEAT_W),
      .DEPTH  (2),
      .COUNT_W(2),
      .PRELOAD(1)
  ) u_sc_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (sc_push),
      .push_data(prs_dec_sc_data),
      .pop      (sc_pop),
      .valid    (sc_valid),
      .count    (sc_count),
      .head     (sc_data)
  );

  wire [PRS_TC_W-1:0] sc_tile = tc_ring[tc_sc_ptr[1:0]];
  wire [4:0] sc_tile_beats = sc_tile[PRS_TC_MS_BEATS+:5];
  wire sc_pending = (tc_sc_ptr != tc_wr_ptr);
  reg [4:0] sc_beat;
  reg [15:0] tensor_scale[0:1];

  // The scale store has a slot for each entry of the tile command ring, so
  // the writer can run as far ahead as the ring holds tiles. A slot is
  // rewritten only after the datapath's last scale read of its old tile,
  // which with one span per cycle follows the end op's issue.
  wire sc_hold;
  wire [1:0] sc_rd_slot;
  wire sc_wr_valid = sc_pending & (sc_tile_beats != 5'd0) & sc_valid &
      ~(sc_hold & (tc_sc_ptr[1:0] == sc_rd_slot));
  wire sc_wr_ready;
  assign sc_pop = sc_wr_valid & sc_wr_ready;
  wire sc_tile_done = sc_pending & ((sc_tile_beats == 5'd0) | (sc_pop & (sc_beat == sc_tile_beats - 1'b1)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_wr_ptr <= {TC_PTR_W{1'b0}};
      tc_sc_ptr <= {TC_PTR_W{1'b0}};
      sc_beat   <= 5'd0;
    end else if (clear) begin
      tc_wr_ptr <= {TC_PTR_W{1'b0}};
      tc_sc_ptr <= {TC_PTR_W{1'b0}};
      sc_beat   <= 5'd0;
    end else begin
      if (tc_push) begin
        tc_wr_ptr <= tc_wr_ptr + 1'b1;
      end
      if (sc_tile_done) begin
        tc_sc_ptr <= tc_sc_ptr + 1'b1;
        sc_beat   <= 5'd0;
      end else if (sc_pop) begin
        sc_beat <= sc_beat + 1'b1;
      end
    end
  end

  // The per-tensor scale is entry 0 of the job's first tile.
  always @(posedge clk) begin
    if (sc_pop && sc_beat == 5'd0 && sc_tile[PRS_TC_JOB_FIRST]) begin
      tensor_scale[sc_tile[PRS_TC_SLOT]] <= sc_data[15:0];
    end
  end

  wire sc_rd_en;
  wire [9:0] sc_rd_base;
  wire [16*SPANS-1:0] sc_rd_scales;

  prs_dq_scale #(
      .SPANS(SPANS)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .wr_valid (sc_wr_valid),
      .wr_ready (sc_wr_ready),
      .wr_slot  (tc_sc_ptr[1:0]),
      .wr_beat  (sc_beat),
      .wr_data  (sc_data),
      .rd_en    (sc_rd_en),
      .rd_slot  (sc_rd_slot),
      .rd_base  (sc_rd_base),
      .rd_scales(sc_rd_scales)
  );

  // SPAN BUNDLES
  wire bd_valid;
  wire [BUNDLE_W-1:0] bd_data;
  wire [BUNDLE_CNT_W-1:0] bd_count;
  wire bd_pop;

  prs_dq_bq #(
      .WIDTH(BUNDLE_W),
      .DEPTH(BUNDLE_DEPTH),
      .CNT_W(BUNDLE_CNT_W)
  ) u_bundles (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(prs_lut_sp_valid),
      .in_data({
        prs_lut_sp_end, prs_lut_sp_token, prs_lut_sp_row[7:0], prs_lut_sp_value, prs_lut_sp_mask
      }),
      .out_valid(bd_valid),
      .out_ready(bd_pop),
      .out_data(bd_data),
      .count(bd_count)
  );

  wire [2:0] bd_mask = bd_data[2:0];
  wire [3*ACC_W-1:0] bd_value = bd_data[3+:3*ACC_W];
  wire [7:0] bd_row = bd_data[3+3*ACC_W+:8];  // the row in the row block
  wire [2:0] bd_token = bd_data[3+3*ACC_W+8+:3];
  wire bd_end = bd_data[BUNDLE_W-1];

  // CREDITS
  // A bundle's credit goes back as soon as the queue has room for it and for
  // every bundle the array can still send, which is its credits plus those
  // in flight. Credits owed are returned one per cycle as room frees. The
  // room ignores a pop in the same cycle, to keep the datapath's stall off
  // this path.
  reg [OWED_W-1:0] owed;
  wire [BUNDLE_CNT_W:0] queued = {1'b0, bd_count} + {{BUNDLE_CNT_W{1'b0}}, prs_lut_sp_valid};
  wire [OWED_W-1:0] owed_now = owed + {{(OWED_W - 1) {1'b0}}, prs_lut_sp_valid};
  wire [BUNDLE_CNT_W:0] room_need = queued + PRS_DQ_CREDITS[BUNDLE_CNT_W:0] + 1'b1;
  wire give = (owed_now != {OWED_W{1'b0}}) &
      (room_need <= BUNDLE_DEPTH[BUNDLE_CNT_W:0] + {{(BUNDLE_CNT_W + 1 - OWED_W) {1'b0}}, owed_now});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= {OWED_W{1'b0}};
      prs_dq_credit <= 1'b0;
    end else if (clear) begin
      owed <= {OWED_W{1'b0}};
      prs_dq_credit <= 1'b0;
    end else begin
      owed <= owed_now - {{(OWED_W - 1) {1'b0}}, give};
      prs_dq_credit <= give;
    end
  end

  // CURRENT TILE
  wire [PRS_TC_W-1:0] tile = tc_ring[tc_pr_ptr[1:0]];
  wire tile_ready = (tc_pr_ptr != tc_sc_ptr);
  wire tile_slot = tile[PRS_TC_SLOT];
  wire [7:0] tile_rb = tile[PRS_TC_RB+:8];
  wire [8:0] tile_rows = tile[PRS_TC_ROWS+:9];
  wire [8:0] tile_kw = tile[PRS_TC_KW+:9];
  wire tile_packed = tile[PRS_TC_PACKED];
  wire [1:0] tile_smode = tile[PRS_TC_SMODE+:2];
  wire [3:0] tile_batch = tile[PRS_TC_BATCH+:4];
  wire tile_rb_first = tile[PRS_TC_RB_FIRST];
  wire tile_rb_last = tile[PRS_TC_RB_LAST];
  wire tile_group = (tile_smode == PRS_SCALE_GROUP);
  wire tile_tensor = (tile_smode == PRS_SCALE_TENSOR);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] kw_up = tile_kw + 9'd127;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] tile_groups = kw_up[8:7];  // C = ceil(kw / 128)

  // OUTPUT HALVES
  reg [1:0] half_state[0:1];
  reg half_slot[0:1];
  reg [7:0] half_rb[0:1];
  reg [8:0] half_rows[0:1];
  reg [3:0] half_batch[0:1];
  reg issue_half;
  reg write_half;
  reg claimed;
  reg [3:0] pass_count;
  reg [2:0] lanes_done;

  wire half_open = claimed | ~tile_rb_last | (half_state[issue_half] == HALF_FREE);

  // OP GENERATION
  // With one span per cycle, every span is an op of its own, except the
  // spans of one row per group, which stay one op and are summed in turn.
  // With three, a bundle is one op. A packed per-group bundle holds spans of
  // three rows, each with its own (s, e), and its rows take a step each.
  wire serial = (SPANS == 1) & ~(tile_group & ~tile_packed);
  wire spread = (SPANS > 1) & tile_group & tile_packed;
  wire [2:0] lanes_left = bd_mask & ~lanes_done;
  wire [2:0] lane_pick = lanes_left[0] ? 3'b001 : (lanes_left[1] ? 3'b010 : 3'b100);
  wire [2:0] lanes_now = serial ? lane_pick : lanes_left;
  wire [2:0] lanes_after = lanes_left & ~lanes_now;
  wire data_op = (lanes_left != 3'b000);
  wire bundle_live = bd_valid & tile_ready & half_open;
  wire op_ready;
  wire op_valid = bundle_live & (data_op | bd_end);
  wire op_fire = op_valid & op_ready;
  wire last_op = data_op ? ((lanes_after == 3'b000) & ~bd_end) : 1'b1;
  assign bd_pop = (op_fire & last_op) | (bundle_live & ~data_op & ~bd_end);
  wire end_fire = op_fire & ~data_op;
  wire last_pass = (pass_count == tile_batch - 1'b1);
  wire tile_done = end_fire & last_pass;

  reg [1:0] lane_index;
  always @(*) begin
    lane_index = 2'd0;
    if (serial) begin
      lane_index = lane_pick[0] ? 2'd0 : (lane_pick[1] ? 2'd1 : 2'd2);
    end
  end

  // Only the first row of the bundle is read, and position j is that row plus j.
  wire [7:0] op_row = bd_row + {6'd0, lane_index};
  wire [ACC_W-1:0] lane_value = bd_value[lane_index*ACC_W+:ACC_W];
  wire [3*ACC_W-1:0] op_value = serial ? {{(2 * ACC_W) {1'b0}}, lane_value} : bd_value;
  wire [2:0] op_mask = serial ? 3'b001 : lanes_now;
  wire [9:0] row_times_groups = (tile_groups == 2'd3) ? ({2'b00, op_row} + {1'b0, op_row, 1'b0}) :
      ((tile_groups == 2'd2) ? {1'b0, op_row, 1'b0} : {2'b00, op_row});
  wire [9:0] op_entry = tile_group ? row_times_groups : {2'b00, op_row};
  wire op_word_last = (op_row[2:0] == 3'd7) | ({1'b0, op_row} == tile_rows - 1'b1);
  wire [15:0] op_absmax = prs_act_absmax[{tile_slot, bd_token, 4'b0000}+:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_pr_ptr <= {TC_PTR_W{1'b0}};
      claimed <= 1'b0;
      pass_count <= 4'd0;
      lanes_done <= 3'd0;
      issue_half <= 1'b0;
    end else if (clear) begin
      tc_pr_ptr <= {TC_PTR_W{1'b0}};
      claimed <= 1'b0;
      pass_count <= 4'd0;
      lanes_done <= 3'd0;
      issue_half <= 1'b0;
    end else begin
      if (bd_pop) begin
        lanes_done <= 3'd0;
      end else if (op_fire && data_op) begin
        lanes_done <= lanes_done | lanes_now;
      end
      if (op_fire && tile_rb_last) begin
        claimed <= 1'b1;
      end
      if (end_fire) begin
        pass_count <= last_pass ? 4'd0 : pass_count + 1'b1;
      end
      if (tile_done) begin
        tc_pr_ptr <= tc_pr_ptr + 1'b1;
        claimed   <= 1'b0;
        if (tile_rb_last) begin
          issue_half <= ~issue_half;
        end
      end
    end
  end

  // DATAPATH
  wire res_valid;
  wire res_end;
  wire res_block_end;
  wire res_half;
  wire [2:0] res_token;
  wire [7:0] res_row;
  wire [SPANS-1:0] res_mask;
  wire [16*SPANS-1:0] res_value;

  prs_dq_fp #(
      .ACC_W (ACC_W),
      .FRAC_W((BUILD_R != 0) ? PRS_ACC_FRAC_R : 0),
      .SPANS (SPANS)
  ) u_fp (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .op_valid       (op_valid),
      .op_ready       (op_ready),
      .op_end         (~data_op),
      .op_block_end   (tile_rb_last & last_pass),
      .op_group       (tile_group),
      .op_spread      (spread),
      .op_tensor      (tile_tensor),
      .op_first       (tile_rb_first),
      .op_last        (tile_rb_last),
      .op_word_last   (op_word_last),
      .op_slot        (tc_pr_ptr[1:0]),
      .op_half        (issue_half),
      .op_token       (bd_token),
      .op_row         (op_row),
      .op_mask        (op_mask),
      .op_value       (op_value),
      .op_entry       (op_entry),
      .op_absmax      (op_absmax),
      .op_tensor_scale(tensor_scale[tile_slot]),
      .sc_rd_en       (sc_rd_en),
      .sc_rd_hold     (sc_hold),
      .sc_rd_slot     (sc_rd_slot),
      .sc_rd_base     (sc_rd_base),
      .sc_rd_scales   (sc_rd_scales),
      .res_valid      (res_valid),
      .res_end        (res_end),
      .res_block_end  (res_block_end),
      .res_half       (res_half),
      .res_token      (res_token),
      .res_row        (res_row),
      .res_mask       (res_mask),
      .res_value      (res_value)
  );

  // OUTPUT BUFFER
  wire ob_rd_en;
  wire [7:0] ob_rd_addr;
  wire ob_rd_grant;
  wire [PRS_DQ_OBUF_W-1:0] ob_rd_data;

  prs_dq_obuf #(
      .SPANS(SPANS)
  ) u_obuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .res_valid(res_valid),
      .res_end  (res_end),
      .res_half (res_half),
      .res_token(res_token),
      .res_row  (res_row),
      .res_mask (res_mask),
      .res_value(res_value),
      .rd_en    (ob_rd_en),
      .rd_addr  (ob_rd_addr),
      .rd_grant (ob_rd_grant),
      .rd_data  (ob_rd_data)
  );

  // COMMITS AND BLOCK STATE
  reg [1:0] commits;
  wire writer_active;
  wire writer_done;
  wire write_start = (half_state[write_half] == HALF_FULL) & (commits != 2'd0) & ~writer_active;
  wire block_full = res_valid & res_end & res_block_end;

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits <= 2'd0;
      write_half <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        half_state[s] <= HALF_FREE;
      end
    end else if (clear) begin
      commits <= 2'd0;
      write_half <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        half_state[s] <= HALF_FREE;
      end
    end else begin
      commits <= commits + {1'b0, prs_seq_commit} - {1'b0, write_start};
      if (write_start) begin
        write_half <= ~write_half;
      end
      for (s = 0; s < 2; s = s + 1) begin
        if (op_fire && tile_rb_last && !claimed && issue_half == s[0]) begin
          half_state[s] <= HALF_FILL;
        end else if (block_full && res_half == s[0]) begin
          half_state[s] <= HALF_FULL;
        end else if (write_start && write_half == s[0]) begin
          half_state[s] <= HALF_WRITE;
        end else if (writer_done && half_state[s] == HALF_WRITE) begin
          half_state[s] <= HALF_FREE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (op_fire && tile_rb_last && !claimed) begin
      half_slot[issue_half]  <= tile_slot;
      half_rb[issue_half]    <= tile_rb;
      half_rows[issue_half]  <= tile_rows;
      half_batch[issue_half] <= tile_batch;
    end
  end

  // WRITE-BACK
  wire write_slot = half_slot[write_half];
  wire [ADDR_W-1:0] write_y_addr = write_slot ? prs_seq_job_info[PRS_JI_W+PRS_JI_Y_ADDR+:ADDR_W] :
      prs_seq_job_info[PRS_JI_Y_ADDR+:ADDR_W];
  wire [31:0] write_y_stride = write_slot ? prs_seq_job_info[PRS_JI_W+PRS_JI_Y_STRIDE+:32] :
      prs_seq_job_info[PRS_JI_Y_STRIDE+:32];

  prs_dq_write #(
      .ADDR_W(ADDR_W)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (write_start),
      .blk_half    (write_half),
      .blk_slot    (write_slot),
      .blk_rb      (half_rb[write_half]),
      .blk_rows    (half_rows[write_half]),
      .blk_batch   (half_batch[write_half]),
      .blk_y_addr  (write_y_addr),
      .blk_y_stride(write_y_stride),
      .active      (writer_active),
      .done        (writer_done),
      .rd_en       (ob_rd_en),
      .rd_addr     (ob_rd_addr),
      .rd_grant    (ob_rd_grant),
      .rd_data     (ob_rd_data),
      .aw_valid    (prs_dq_aw_valid),
      .aw_ready    (prs_seq_dq_aw_ready),
      .aw_addr     (prs_dq_aw_addr),
      .aw_len      (prs_dq_aw_len),
      .w_valid     (prs_dq_w_valid),
      .w_ready     (prs_seq_dq_w_ready),
      .w_data      (prs_dq_w_data),
      .w_strb      (prs_dq_w_strb),
      .w_last      (prs_dq_w_last),
      .b_valid     (prs_seq_dq_b_valid),
      .b_resp      (prs_seq_dq_b_resp),
      .st_valid    (prs_dq_st_valid),
      .st_slot     (prs_dq_st_slot),
      .st_code     (prs_dq_st_code),
      .st_loc      (prs_dq_st_loc),
      .flush_req   (prs_seq_flush_req),
      .idle        (prs_dq_idle)
  );

endmodule
