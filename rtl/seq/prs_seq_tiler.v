// Tile command generator and the consumer command queues.
module prs_seq_tiler #(
    parameter integer BUILD_R = 0,
    parameter integer TC_W    = 102
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // JOB TO TILE
    input  wire        start,
    input  wire        start_slot,
    input  wire [16:0] job_rows,
    input  wire [15:0] job_cols,
    input  wire [ 1:0] job_pack,
    input  wire [ 1:0] job_smode,
    input  wire [ 3:0] job_flags,
    input  wire [ 3:0] job_batch,
    output wire        idle,
    output wire        last_issued,

    // COMMAND QUEUES
    output wire            prs_seq_tc_dec_valid,
    input  wire            prs_dec_tc_ready,
    output wire [TC_W-1:0] prs_seq_tc_dec,
    output wire            prs_seq_tc_tbl_valid,
    input  wire            prs_tbl_tc_ready,
    output wire [TC_W-1:0] prs_seq_tc_tbl,
    output wire            prs_seq_tc_lut_valid,
    input  wire            prs_lut_tc_ready,
    output wire [TC_W-1:0] prs_seq_tc_lut,
    output wire            prs_seq_tc_dq_valid,
    input  wire            prs_dq_tc_ready,
    output wire [TC_W-1:0] prs_seq_tc_dq,
    output wire            prs_seq_tc_cor_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire            prs_cor_tc_ready,      // no correction queue in build D
    // verilator lint_on UNUSEDSIGNAL
    output wire [TC_W-1:0] prs_seq_tc_cor
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer QUEUE_CNT_W = 4;

  // PIPELINE ENABLE
  // The whole pipeline holds while the output tile waits for room in any
  // queue, so a tile enters every queue in the same cycle.
  wire        ready_dec;
  wire        ready_tbl;
  wire        ready_lut;
  wire        ready_dq;
  wire        ready_cor;
  wire        all_ready = ready_dec && ready_tbl && ready_lut && ready_dq && ready_cor;

  reg         out_valid;
  wire        push = out_valid && all_ready;
  wire        advance = !out_valid || all_ready;

  // TILE WALK
  reg         active;
  reg         slot;
  reg  [16:0] rows_left;
  reg  [15:0] cols_left;
  reg  [ 7:0] block;
  reg  [ 6:0] slice;
  reg  [14:0] k0;
  reg  [15:0] cols;
  reg  [ 1:0] pack;
  reg  [ 1:0] smode;
  reg  [ 3:0] flags;
  reg  [ 3:0] batch;

  wire        slice_last = (cols_left <= PRS_SLICE_K[15:0]);
  wire        block_last = (rows_left <= PRS_TILE_ROWS[16:0]);
  wire [ 8:0] tile_rows = block_last ? rows_left[8:0] : PRS_TILE_ROWS[8:0];
  wire [ 8:0] tile_kw = slice_last ? cols_left[8:0] : PRS_SLICE_K[8:0];
  wire        emit = active && advance;

  assign idle        = !active;
  assign last_issued = emit && slice_last && block_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      slot      <= 1'b0;
      rows_left <= 17'd0;
      cols_left <= 16'd0;
      block     <= 8'd0;
      slice     <= 7'd0;
      k0        <= 15'd0;
      cols      <= 16'd0;
      pack      <= 2'd0;
      smode     <= 2'd0;
      flags     <= 4'd0;
      batch     <= 4'd0;
    end else if (flush) begin
      active <= 1'b0;
    end else if (start && !active) begin
      active    <= 1'b1;
      slot      <= start_slot;
      rows_left <= job_rows;
      cols_left <= job_cols;
      block     <= 8'd0;
      slice     <= 7'd0;
      k0        <= 15'd0;
      cols      <= job_cols;
      pack      <= job_pack;
      smode     <= job_smode;
      flags     <= job_flags;
      batch     <= job_batch;
    end else if (emit) begin
      if (!slice_last) begin
        slice     <= slice + 7'd1;
        k0        <= k0 + PRS_SLICE_K[14:0];
        cols_left <= cols_left - PRS_SLICE_K[15:0];
      end else begin
        slice     <= 7'd0;
        k0        <= 15'd0;
        cols_left <= cols;
        block     <= block + 8'd1;
        rows_left <= rows_left - PRS_TILE_ROWS[16:0];
        if (block_last) begin
          active <= 1'b0;
        end
      end
    end
  end

  // STAGE 1 AND 2: POSITION FIELDS
  reg            valid_s1;
  reg            valid_s2;
  reg [TC_W-1:0] tile_s1;
  reg [TC_W-1:0] tile_s2;
  reg [TC_W-1:0] tile_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else if (advance) begin
      valid_s1  <= emit;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tile_s1                   <= {TC_W{1'b0}};
      tile_s1[PRS_TC_SLOT]      <= slot;
      tile_s1[PRS_TC_RB+:8]     <= block;
      tile_s1[PRS_TC_ROWS+:9]   <= tile_rows;
      tile_s1[PRS_TC_SLICE+:7]  <= slice;
      tile_s1[PRS_TC_K0+:15]    <= k0;
      tile_s1[PRS_TC_KW+:9]     <= tile_kw;
      tile_s1[PRS_TC_PACK+:2]   <= pack;
      tile_s1[PRS_TC_SMODE+:2]  <= smode;
      tile_s1[PRS_TC_BATCH+:4]  <= batch;
      tile_s1[PRS_TC_RB_FIRST]  <= (slice == 7'd0);
      tile_s1[PRS_TC_RB_LAST]   <= slice_last;
      tile_s1[PRS_TC_JOB_FIRST] <= (block == 8'd0) && (slice == 7'd0);
      tile_s1[PRS_TC_JOB_LAST]  <= slice_last && block_last;
      tile_s2                   <= tile_s1;
    end
  end

  // STAGE 1 AND 2: LENGTHS
  wire [6:0] calc_groups;
  wire       calc_packed;
  wire [8:0] calc_lrows;
  wire [4:0] calc_ms_beats;
  wire [3:0] calc_mo_beats;
  wire [5:0] calc_mr_beats;
  wire [8:0] calc_wt_beats;

  prs_seq_tile_calc u_calc (
      .clk        (clk),
      .en         (advance),
      .rows       (tile_rows),
      .kw         (tile_kw),
      .pack       (pack),
      .smode      (smode),
      .affine     (flags[PRS_FLAG_AFFINE]),
      .residuals  (flags[PRS_FLAG_RESIDUALS]),
      .job_first  ((block == 8'd0) && (slice == 7'd0)),
      .rb_last    (slice_last),
      .groups     (calc_groups),
      .packed_tile(calc_packed),
      .lrows      (calc_lrows),
      .ms_beats   (calc_ms_beats),
      .mo_beats   (calc_mo_beats),
      .mr_beats   (calc_mr_beats),
      .wt_beats   (calc_wt_beats)
  );

  // OUTPUT TILE
  always @(posedge clk) begin
    if (advance) begin
      tile_out                     <= tile_s2;
      tile_out[PRS_TC_GROUPS+:7]   <= calc_groups;
      tile_out[PRS_TC_PACKED]      <= calc_packed;
      tile_out[PRS_TC_LROWS+:9]    <= calc_lrows;
      tile_out[PRS_TC_MS_BEATS+:5] <= calc_ms_beats;
      tile_out[PRS_TC_MO_BEATS+:4] <= calc_mo_beats;
      tile_out[PRS_TC_MR_BEATS+:6] <= calc_mr_beats;
      tile_out[PRS_TC_WT_BEATS+:9] <= calc_wt_beats;
    end
  end

  // QUEUES
  // verilator lint_off UNUSEDSIGNAL
  wire [QUEUE_CNT_W-1:0] count_dec;  // queue levels are read by the checker
  wire [QUEUE_CNT_W-1:0] count_tbl;
  wire [QUEUE_CNT_W-1:0] count_lut;
  wire [QUEUE_CNT_W-1:0] count_dq;
  // verilator lint_on UNUSEDSIGNAL

  prs_fifo #(
      .WIDTH(TC_W),
      .DEPTH(PRS_TC_FIFO),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue_dec (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (push),
      .in_ready (ready_dec),
      .in_data  (tile_out),
      .out_valid(prs_seq_tc_dec_valid),
      .out_ready(prs_dec_tc_ready),
      .out_data (prs_seq_tc_dec),
      .count    (count_dec)
  );

  prs_fifo #(
      .WIDTH(TC_W),
      .DEPTH(PRS_TC_FIFO),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue_tbl (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (push),
      .in_ready (ready_tbl),
      .in_data  (tile_out),
      .out_valid(prs_seq_tc_tbl_valid),
      .out_ready(prs_tbl_tc_ready),
      .out_data (prs_seq_tc_tbl),
      .count    (count_tbl)
  );

  prs_fifo #(
      .WIDTH(TC_W),
      .DEPTH(PRS_TC_FIFO),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue_lut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (push),
      .in_ready (ready_lut),
      .in_data  (tile_out),
      .out_valid(prs_seq_tc_lut_valid),
      .out_ready(prs_lut_tc_ready),
      .out_data (prs_seq_tc_lut),
      .count    (count_lut)
  );

  prs_fifo #(
      .WIDTH(TC_W),
      .DEPTH(PRS_TC_FIFO),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue_dq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (push),
      .in_ready (ready_dq),
      .in_data  (tile_out),
      .out_valid(prs_seq_tc_dq_valid),
      .out_ready(prs_dq_tc_ready),
      .out_data (prs_seq_tc_dq),
      .count    (count_dq)
  );

  generate
    if (BUILD_R != 0) begin : g_cor
      // verilator lint_off UNUSEDSIGNAL
      wire [QUEUE_CNT_W-1:0] count_cor;
      // verilator lint_on UNUSEDSIGNAL

      prs_fifo #(
          .WIDTH(TC_W),
          .DEPTH(PRS_TC_FIFO),
          .CNT_W(QUEUE_CNT_W)
      ) u_queue_cor (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flush),
          .in_valid (push),
          .in_ready (ready_cor),
          .in_data  (tile_out),
          .out_valid(prs_seq_tc_cor_valid),
          .out_ready(prs_cor_tc_ready),
          .out_data (prs_seq_tc_cor),
          .count    (count_cor)
      );
    end else begin : g_no_cor
      assign ready_cor            = 1'b1;
      assign prs_seq_tc_cor_valid = 1'b0;
      assign prs_seq_tc_cor       = {TC_W{1'b0}};
    end
  endgenerate

endmodule
