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

  localparam integer DEPTH = PRS_TC_FIFO;
  localparam integer PTR_W = 3;
  localparam integer COUNT_W = 4;
  localparam integer USERS = (BUILD_R != 0) ? 5 : 4;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] LAST_ENTRY = DEPTH[PTR_W-1:0] - 1'b1;

  // PIPELINE ENABLE
  // The whole pipeline holds while the finished tile waits for room in any
  // queue, so a tile enters every queue in the same cycle.
  wire [USERS-1:0] user_room;
  wire all_ready = &user_room;

  reg valid_s1;
  reg valid_s2;
  wire push = valid_s2 && all_ready;
  wire advance = !valid_s2 || all_ready;

  // TILE WALK
  reg active;
  reg slot;
  reg [16:0] rows_left;
  reg [15:0] cols_left;
  reg [7:0] block;
  reg [6:0] slice;
  reg [14:0] k0;
  reg [15:0] cols;
  reg [1:0] pack;
  reg [1:0] smode;
  reg [3:0] flags;
  reg [3:0] batch;

  wire slice_last = (cols_left <= PRS_SLICE_K[15:0]);
  wire block_last = (rows_left <= PRS_TILE_ROWS[16:0]);
  wire [8:0] tile_rows = block_last ? rows_left[8:0] : PRS_TILE_ROWS[8:0];
  wire [8:0] tile_kw = slice_last ? cols_left[8:0] : PRS_SLICE_K[8:0];
  wire emit = active && advance;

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
  reg [TC_W-1:0] tile_s1;
  reg [TC_W-1:0] tile_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= emit;
      valid_s2 <= valid_s1;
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

  // FINISHED TILE
  reg [TC_W-1:0] tile_out;

  always @(*) begin
    tile_out                     = tile_s2;
    tile_out[PRS_TC_GROUPS+:7]   = calc_groups;
    tile_out[PRS_TC_PACKED]      = calc_packed;
    tile_out[PRS_TC_LROWS+:9]    = calc_lrows;
    tile_out[PRS_TC_MS_BEATS+:5] = calc_ms_beats;
    tile_out[PRS_TC_MO_BEATS+:4] = calc_mo_beats;
    tile_out[PRS_TC_MR_BEATS+:6] = calc_mr_beats;
    tile_out[PRS_TC_WT_BEATS+:9] = calc_wt_beats;
  end

  // SHARED QUEUE STORAGE
  // Every queue takes the same tiles in the same order, so one store of eight
  // tiles serves all of them and each queue keeps only its read pointer and
  // level. Each entry loads whole on its own gated clock, so its flops need no
  // enable mux.
  reg [PTR_W-1:0] write_ptr;
  wire [TC_W-1:0] stored[0:DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
    end else if (flush) begin
      write_ptr <= {PTR_W{1'b0}};
    end else if (push) begin
      write_ptr <= (write_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : write_ptr + 1'b1;
    end
  end

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_entry
      localparam [PTR_W-1:0] SELF = index;

      prs_gated_reg #(
          .WIDTH(TC_W)
      ) u_entry (
          .clk (clk),
          .load(push && (write_ptr == SELF)),
          .d   (tile_out),
          .q   (stored[index])
      );
    end
  endgenerate

  // QUEUES
  // Consumers in the order dec, tbl, lut, dq, cor.
  wire [USERS-1:0] user_ready;
  wire [USERS-1:0] user_valid;
  wire [USERS*TC_W-1:0] user_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [USERS*PTR_W-1:0] user_read;  // pointers and levels are read by the checker
  wire [USERS*COUNT_W-1:0] user_count;
  // verilator lint_on UNUSEDSIGNAL

  genvar user;
  generate
    for (user = 0; user < USERS; user = user + 1) begin : g_user
      reg [PTR_W-1:0] read_ptr;
      reg [COUNT_W-1:0] count;

      wire pop = user_valid[user] && user_ready[user];

      assign user_room[user] = (count != FULL);
      assign user_valid[user] = (count != {COUNT_W{1'b0}});
      assign user_data[user*TC_W+:TC_W] = stored[read_ptr];
      assign user_read[user*PTR_W+:PTR_W] = read_ptr;
      assign user_count[user*COUNT_W+:COUNT_W] = count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_ptr <= {PTR_W{1'b0}};
          count    <= {COUNT_W{1'b0}};
        end else if (flush) begin
          read_ptr <= {PTR_W{1'b0}};
          count    <= {COUNT_W{1'b0}};
        end else begin
          if (pop) begin
            read_ptr <= (read_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : read_ptr + 1'b1;
          end
          count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
        end
      end
    end
  endgenerate

  assign user_ready[0]        = prs_dec_tc_ready;
  assign user_ready[1]        = prs_tbl_tc_ready;
  assign user_ready[2]        = prs_lut_tc_ready;
  assign user_ready[3]        = prs_dq_tc_ready;

  assign prs_seq_tc_dec_valid = user_valid[0];
  assign prs_seq_tc_tbl_valid = user_valid[1];
  assign prs_seq_tc_lut_valid = user_valid[2];
  assign prs_seq_tc_dq_valid  = user_valid[3];
  assign prs_seq_tc_dec       = user_data[0*TC_W+:TC_W];
  assign prs_seq_tc_tbl       = user_data[1*TC_W+:TC_W];
  assign prs_seq_tc_lut       = user_data[2*TC_W+:TC_W];
  assign prs_seq_tc_dq        = user_data[3*TC_W+:TC_W];

  generate
    if (BUILD_R != 0) begin : g_cor
      assign user_ready[USERS-1] = prs_cor_tc_ready;
      assign prs_seq_tc_cor_valid = user_valid[USERS-1];
      assign prs_seq_tc_cor = user_data[(USERS-1)*TC_W+:TC_W];
    end else begin : g_no_cor
      assign prs_seq_tc_cor_valid = 1'b0;
      assign prs_seq_tc_cor       = {TC_W{1'b0}};
    end
  endgenerate

endmodule
