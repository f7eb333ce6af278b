// Formal harness of the tile buffer and its control: one tagged lane row through every pass.
module prs_lut_tilebuf_formal #(
    parameter integer QUARTERS  = 1,
    parameter integer MAX_LROWS = 3,
    parameter integer MAX_BATCH = 2,
    parameter integer TILE_W    = 3
) (
    input wire clk,
    input wire rst_n,

    // tile command choices
    input wire       tc_valid,
    input wire [2:0] tc_lrows,
    input wire [3:0] tc_batch,

    // lane rows, tables and credits
    input wire lr_valid,
    input wire tdone,
    input wire credit,

    // held constant by assumption, because read_slang drops the anyconst attribute
    input wire [TILE_W-1:0] track_tile,
    input wire [       2:0] track_row
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The lane row is cut to three bits a quarter. The tagged row holds q + 1
  // in quarter q and every other row holds zero, so a wrong row, quarter or
  // stale word shows in the read data.
  localparam integer USED_W = 3;
  localparam integer LROW_W = USED_W * QUARTERS;
  localparam integer ROW_W = 3;
  localparam integer WORD_W = 2;
  localparam integer ACC_ADDR_W = 3 + WORD_W;
  localparam integer TILES = 1 << TILE_W;

  // HELD CHOICES
  reg init_done = 1'b0;
  reg [TILE_W+2:0] held;

  always @(posedge clk) begin
    init_done <= 1'b1;
    held <= {track_tile, track_row};
  end

  assume property (@(posedge clk) !init_done || ({track_tile, track_row} == held));
  assume property (@(posedge clk) init_done == rst_n);

  // TILE COMMANDS
  reg [TILE_W-1:0] tc_count;
  reg tc_held;
  reg [PRS_TC_W-1:0] tc_last;
  wire tc_ready;
  wire tc_fire = tc_valid && tc_ready;

  // Fields that steer only the accumulators and spans are fixed: full slices
  // of one row per lane row, row scales, one slice per row block.
  wire [6:0] tc_groups = 7'd96;
  wire tc_packed = 1'b0;
  wire [3:0] tc_rows = {1'b0, tc_lrows};
  wire [1:0] tc_smode = PRS_SCALE_ROW;
  wire tc_rb_first = 1'b1;
  wire tc_rb_last = 1'b1;

  wire [PRS_TC_W-1:0] tc_word = {
    9'd1,  // WT_BEATS
    6'd0,  // MR_BEATS
    4'd0,  // MO_BEATS
    5'd1,  // MS_BEATS
    2'b11,  // JOB_LAST, JOB_FIRST
    tc_rb_last,
    tc_rb_first,
    tc_batch,
    tc_smode,
    PRS_PACK_3OF4,
    {6'd0, tc_lrows},  // LROWS
    tc_packed,
    tc_groups,
    {tc_groups, 2'b00},  // KW
    15'd0,  // K0
    7'd0,  // SLICE
    {5'd0, tc_rows},  // ROWS
    8'd0,  // RB
    1'b0  // SLOT
  };

  assume property (@(posedge clk) (tc_lrows != 3'd0) && (tc_lrows <= MAX_LROWS));
  assume property (@(posedge clk) (tc_batch != 4'd0) && (tc_batch <= MAX_BATCH));
  assume property (@(posedge clk) !tc_held || (tc_valid && (tc_word == tc_last)));
  assume property (@(posedge clk) !tc_valid || (tc_count != TILES - 1));
  assume property (@(posedge clk) !(tc_valid && tc_count == track_tile) || (track_row < tc_lrows));

  reg [2:0] tile_lrows[0:TILES-1];
  reg [3:0] tile_batch[0:TILES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_count <= {TILE_W{1'b0}};
      tc_held  <= 1'b0;
    end else begin
      tc_held <= tc_valid && !tc_ready;
      if (tc_fire) begin
        tc_count <= tc_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    tc_last <= tc_word;
    if (tc_fire) begin
      tile_lrows[tc_count] <= tc_lrows;
      tile_batch[tc_count] <= tc_batch;
    end
  end

  // LANE ROWS IN
  reg [TILE_W-1:0] write_tile;
  reg [2:0] write_row;
  reg lr_held;
  wire lr_ready;
  wire lr_offer = lr_valid && (write_tile != tc_count);
  wire lr_fire = lr_offer && lr_ready;
  wire write_tagged = (write_tile == track_tile) && (write_row == track_row);
  reg [LROW_W-1:0] lr_data;
  integer quarter;

  always @(*) begin
    for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin
      lr_data[USED_W*quarter+:USED_W] = write_tagged ? USED_W'(quarter + 1) : {USED_W{1'b0}};
    end
  end

  assume property (@(posedge clk) !lr_held || lr_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tile <= {TILE_W{1'b0}};
      write_row  <= 3'd0;
      lr_held    <= 1'b0;
    end else begin
      lr_held <= lr_offer && !lr_ready;
      if (lr_fire) begin
        if (write_row + 3'd1 == tile_lrows[write_tile]) begin
          write_tile <= write_tile + 1'b1;
          write_row  <= 3'd0;
        end else begin
          write_row <= write_row + 3'd1;
        end
      end
    end
  end

  // Tables come one at a time into the spare copy, and credits only return
  // for spans sent.
  assume property (@(posedge clk) !tdone || (!dut_ctrl.spare_full && (dut_ctrl.tables_ready != 2'd3)));
  assume property (@(posedge clk) !credit || (dut_ctrl.credits < 5'(PRS_DQ_CREDITS)));

  // DESIGN
  wire wr_push;
  wire wr_half;
  wire [ROW_W-1:0] wr_row;
  wire wr_room;
  wire wr_done;
  wire wr_done_half;
  wire rd_valid_s1;
  wire rd_half_s1;
  wire [ROW_W-1:0] rd_row_s1;
  wire [1:0] quarter_s2;
  wire [USED_W-1:0] rd_data_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire trel;
  wire load;
  wire cv_take;
  wire [39:0] s5_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_lut_ctrl #(
      .TC_W      (PRS_TC_W),
      .QUARTERS  (QUARTERS),
      .CREDITS   (PRS_DQ_CREDITS),
      .ROW_W     (ROW_W),
      .WORD_W    (WORD_W),
      .ACC_ADDR_W(ACC_ADDR_W),
      .CORRECT   (0)
  ) dut_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_flush       (1'b0),
      .prs_seq_tc_lut_valid(tc_valid),
      .prs_lut_tc_ready    (tc_ready),
      .prs_seq_tc_lut      (tc_word),
      .prs_dec_lr_valid    (lr_offer),
      .prs_lut_lr_ready    (lr_ready),
      .prs_lut_wr_push     (wr_push),
      .prs_lut_wr_half     (wr_half),
      .prs_lut_wr_row      (wr_row),
      .prs_lut_wr_room     (wr_room),
      .prs_lut_wr_done     (wr_done),
      .prs_lut_wr_done_half(wr_done_half),
      .prs_lut_rd_valid_s1 (rd_valid_s1),
      .prs_lut_rd_half_s1  (rd_half_s1),
      .prs_lut_rd_row_s1   (rd_row_s1),
      .prs_lut_quarter_s2  (quarter_s2),
      .prs_tbl_tdone       (tdone),
      .prs_lut_trel        (trel),
      .prs_lut_load        (load),
      .prs_dq_credit       (credit),
      .prs_lut_cv_ok       (1'b1),
      .prs_lut_cv_take     (cv_take),
      .prs_lut_valid_s5    (s5_unused[0]),
      .prs_lut_emit_s5     (s5_unused[1]),
      .prs_lut_end_s5      (s5_unused[2]),
      .prs_lut_mask_s5     (s5_unused[5:3]),
      .prs_lut_group_s5    (s5_unused[6]),
      .prs_lut_packed_s5   (s5_unused[7]),
      .prs_lut_start_s5    (s5_unused[8]),
      .prs_lut_quarter_s5  (s5_unused[10:9]),
      .prs_lut_token_s5    (s5_unused[13:11]),
      .prs_lut_rb_s5       (s5_unused[21:14]),
      .prs_lut_r0_s5       (s5_unused[24:22]),
      .prs_lut_lane0_s5    (s5_unused[27:25]),
      .prs_lut_nrows_s5    (s5_unused[29:28]),
      .prs_lut_new_a_s5    (s5_unused[30]),
      .prs_lut_straddle_s5 (s5_unused[31]),
      .prs_lut_write_a_s5  (s5_unused[32]),
      .prs_lut_write_b_s5  (s5_unused[33]),
      .prs_lut_read_s5     (s5_unused[34]),
      .prs_lut_addr_a_s5   (s5_unused[39:35]),
      .prs_lut_addr_b_s5   ()
  );

  prs_lut_tilebuf #(
      .LROW_W(LROW_W),
      .USED_W(USED_W),
      .ROW_W (ROW_W)
  ) dut_buf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_flush       (1'b0),
      .prs_lut_wr_push     (wr_push),
      .prs_lut_wr_half     (wr_half),
      .prs_lut_wr_row      (wr_row),
      .prs_lut_wr_data     (lr_data),
      .prs_lut_wr_room     (wr_room),
      .prs_lut_wr_done     (wr_done),
      .prs_lut_wr_done_half(wr_done_half),
      .prs_lut_rd_valid_s1 (rd_valid_s1),
      .prs_lut_rd_half_s1  (rd_half_s1),
      .prs_lut_rd_row_s1   (rd_row_s1),
      .prs_lut_quarter_s2  (quarter_s2),
      .prs_lut_rd_data_s2  (rd_data_s2)
  );

  // READ ORDER
  // Every tile is read batch times, each token pass in QUARTERS quarter
  // passes, each quarter pass over its lane rows in order.
  reg valid_s2;
  reg [TILE_W-1:0] read_tile;
  reg [3:0] read_pass;
  reg [1:0] read_quarter;
  reg [2:0] read_row;
  reg seen_replay;

  wire read_last_row = (read_row + 3'd1 == tile_lrows[read_tile]);
  wire read_last_quarter = (read_quarter == 2'(QUARTERS - 1));
  wire read_last_pass = (read_pass + 4'd1 == tile_batch[read_tile]);
  wire read_tagged = (read_tile == track_tile) && (read_row == track_row);
  wire [USED_W-1:0] want = read_tagged ? USED_W'(read_quarter) + 1'b1 : {USED_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      read_tile    <= {TILE_W{1'b0}};
      read_pass    <= 4'd0;
      read_quarter <= 2'd0;
      read_row     <= 3'd0;
      seen_replay  <= 1'b0;
    end else begin
      valid_s2 <= rd_valid_s1;
      if (valid_s2) begin
        if (read_tagged && read_pass != 4'd0) begin
          seen_replay <= 1'b1;
        end
        if (!read_last_row) begin
          read_row <= read_row + 3'd1;
        end else begin
          read_row <= 3'd0;
          if (!read_last_quarter) begin
            read_quarter <= read_quarter + 2'd1;
          end else begin
            read_quarter <= 2'd0;
            if (!read_last_pass) begin
              read_pass <= read_pass + 4'd1;
            end else begin
              read_pass <= 4'd0;
              read_tile <= read_tile + 1'b1;
            end
          end
        end
      end
    end
  end

  a_read_data :
  assert property (@(posedge clk) !(rst_n && valid_s2) || (rd_data_s2 == want));
  a_read_quarter :
  assert property (@(posedge clk) !(rst_n && valid_s2) || (quarter_s2 == read_quarter));
  a_read_written :
  assert property (@(posedge clk)
      !(rst_n && valid_s2) || (read_tile != write_tile) || (read_row < write_row));

  // REACHABILITY
  // The bounded runs must reach the tagged row in its last quarter, in a
  // replayed pass, and in the third tile, which reuses the first half.
  c_first_pass_done :
  cover property (@(posedge clk)
      rst_n && valid_s2 && read_tagged && (read_quarter == 2'(QUARTERS - 1)) && (read_pass == 4'd0));
  c_replay :
  cover property (@(posedge clk) rst_n && valid_s2 && read_tagged && (read_pass == 4'd1));
  c_last_quarter :
  cover property (@(posedge clk)
      rst_n && valid_s2 && read_tagged && (read_quarter == 2'(QUARTERS - 1)) && (read_pass == 4'd1));
  c_half_reuse :
  cover property (@(posedge clk) rst_n && valid_s2 && read_tagged && (track_tile == TILE_W'(2)));
  c_bank_conflict :
  cover property (@(posedge clk) rst_n && rd_valid_s1 && (dut_buf.queue_count != 2'd0) && !wr_done);

endmodule
