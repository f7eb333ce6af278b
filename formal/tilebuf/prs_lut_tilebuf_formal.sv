// Formal harness of the tile buffer and its control: one tagged lane row through every pass.
module prs_lut_tilebuf_formal #(
    parameter integer QUARTERS  = 1,
    parameter integer ROW_W     = 4,
    parameter integer MAX_BATCH = 8
) (
    input wire clk,
    input wire rst_n,

    // tile command choices
    input wire           tc_valid,
    input wire [ROW_W:0] tc_lrows,
    input wire [    3:0] tc_batch,

    // lane rows, tag choice, tables and credits
    input wire lr_valid,
    input wire pick,
    input wire tdone,
    input wire credit
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The lane row is cut to three bits a quarter. The tagged row holds q + 1
  // in quarter q and every other row holds zero.
  localparam integer USED_W = 3;
  localparam integer LROW_W = USED_W * QUARTERS;
  localparam integer LROWS_W = ROW_W + 1;
  localparam integer MAX_LROWS = 1 << ROW_W;
  localparam integer WORD_INDEX_W = ROW_W - 1;
  localparam integer ACC_ADDR_W = 3 + WORD_INDEX_W;
  localparam integer TILE_W = 2;  // tile count modulo 4, at most two in flight
  localparam integer POS_W = TILE_W + ROW_W;
  localparam integer READ_W = TILE_W + 3 + 2 + ROW_W;
  localparam integer ENTRY_W = 1 + ROW_W + LROW_W;
  localparam integer BANK_WORDS = 1 << ROW_W;
  localparam [1:0] LAST_QUARTER = 2'(QUARTERS - 1);

  localparam [1:0] TAG_IDLE = 2'd0;
  localparam [1:0] TAG_QUEUED = 2'd1;  // pushed, not yet in the RAM
  localparam [1:0] TAG_RAM = 2'd2;  // in the RAM until its tile is released

  reg [LROW_W-1:0] pattern;
  integer quarter;

  always @(*) begin
    for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin
      pattern[USED_W*quarter+:USED_W] = USED_W'(quarter + 1);
    end
  end

  reg init_done = 1'b0;

  always @(posedge clk) begin
    init_done <= 1'b1;
  end

  assume property (@(posedge clk) init_done == rst_n);

  // TILE COMMANDS
  // Fields that steer only the accumulators and spans are fixed: full slices
  // of one row per lane row, row scales, one slice per row block.
  function automatic [PRS_TC_W-1:0] command(input [LROWS_W-1:0] lrows, input [3:0] batch);
    command = {
      9'd1,  // WT_BEATS
      6'd0,  // MR_BEATS
      4'd0,  // MO_BEATS
      5'd1,  // MS_BEATS
      2'b11,  // JOB_LAST, JOB_FIRST
      2'b11,  // RB_LAST, RB_FIRST
      batch,
      PRS_SCALE_ROW,
      PRS_PACK_3OF4,
      9'(lrows),  // LROWS
      1'b0,  // PACKED
      7'd96,  // GROUPS
      9'd384,  // KW
      15'd0,  // K0
      7'd0,  // SLICE
      9'(lrows),  // ROWS
      8'd0,  // RB
      1'b0  // SLOT
    };
  endfunction

  reg [TILE_W-1:0] tc_count;
  reg tc_held;
  reg [PRS_TC_W-1:0] tc_last;
  reg [4*LROWS_W-1:0] ring_lrows;
  reg [4*4-1:0] ring_batch;
  wire tc_ready;
  wire tc_fire = tc_valid && tc_ready;
  wire [PRS_TC_W-1:0] tc_word = command(tc_lrows, tc_batch);

  assume property (@(posedge clk) (tc_lrows != 0) && (tc_lrows <= MAX_LROWS));
  assume property (@(posedge clk) (tc_batch != 4'd0) && (tc_batch <= MAX_BATCH));
  assume property (@(posedge clk) !tc_held || (tc_valid && (tc_word == tc_last)));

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
      ring_lrows[tc_count*LROWS_W+:LROWS_W] <= tc_lrows;
      ring_batch[tc_count*4+:4] <= tc_batch;
    end
  end

  function automatic [LROWS_W-1:0] lrows_of(input [TILE_W-1:0] tile);
    lrows_of = ring_lrows[tile*LROWS_W+:LROWS_W];
  endfunction

  function automatic [3:0] batch_of(input [TILE_W-1:0] tile);
    batch_of = ring_batch[tile*4+:4];
  endfunction

  // Next lane row in write order, as {tile, row}.
  function automatic [POS_W-1:0] next_row(input [POS_W-1:0] at);
    if ({1'b0, at[ROW_W-1:0]} + 1'b1 == lrows_of(at[POS_W-1:ROW_W])) begin
      next_row = {at[POS_W-1:ROW_W] + 1'b1, {ROW_W{1'b0}}};
    end else begin
      next_row = at + 1'b1;
    end
  endfunction

  // Next read in pass order, as {tile, pass, quarter, row}.
  function automatic [READ_W-1:0] next_read(input [READ_W-1:0] at);
    reg [TILE_W-1:0] tile;
    reg [2:0] pass;
    reg [1:0] part;
    reg [ROW_W-1:0] row;
    begin
      {tile, pass, part, row} = at;
      if ({1'b0, row} + 1'b1 != lrows_of(tile)) begin
        row = row + 1'b1;
      end else begin
        row = {ROW_W{1'b0}};
        if (part != LAST_QUARTER) begin
          part = part + 2'd1;
        end else begin
          part = 2'd0;
          if ({1'b0, pass} + 4'd1 != batch_of(tile)) begin
            pass = pass + 3'd1;
          end else begin
            pass = 3'd0;
            tile = tile + 1'b1;
          end
        end
      end
      next_read = {tile, pass, part, row};
    end
  endfunction

  // TAG
  // One lane row, picked freely as it is pushed while no tag is live, is
  // followed until its tile is released. Any lane row of any tile can be
  // the tagged one.
  reg [1:0] tag_state;
  reg [TILE_W-1:0] tag_tile;
  reg [ROW_W-1:0] tag_row;
  wire tag_live = (tag_state == TAG_QUEUED) || (tag_state == TAG_RAM);

  function automatic [LROW_W-1:0] data_of(input [POS_W-1:0] at);
    data_of = (tag_live && (at == {tag_tile, tag_row})) ? pattern : {LROW_W{1'b0}};
  endfunction

  // LANE ROWS IN
  reg [TILE_W-1:0] write_tile;
  reg [ROW_W-1:0] write_row;
  reg lr_held;
  wire lr_ready;
  wire lr_offer = lr_valid && (write_tile != tc_count);
  wire lr_fire = lr_offer && lr_ready;
  wire pick_now = lr_fire && pick && (tag_state == TAG_IDLE);
  wire [LROW_W-1:0] lr_data = pick_now ? pattern : {LROW_W{1'b0}};
  wire [POS_W-1:0] write_at = {write_tile, write_row};

  assume property (@(posedge clk) !lr_held || lr_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tile <= {TILE_W{1'b0}};
      write_row  <= {ROW_W{1'b0}};
      lr_held    <= 1'b0;
    end else begin
      lr_held <= lr_offer && !lr_ready;
      if (lr_fire) begin
        {write_tile, write_row} <= next_row(write_at);
      end
    end
  end

  // Tables come one at a time into the spare copy, and credits only return
  // for spans sent.
  assume property (@(posedge clk) !tdone || (!dut_ctrl.spare_full && (dut_ctrl.tables_ready != 2'd3)));
  assume property (@(posedge clk) !credit || (dut_ctrl.credits < 5'(PRS_DQ_CREDITS)));

`ifdef PRS_FORMAL_PACED
  // The cover runs offer every command, lane row, table and credit as soon
  // as it is allowed, so that the deep covers are reached in time. Each
  // trace found is also a trace of the free environment.
  assume property (@(posedge clk) tc_valid && lr_valid);
  assume property (@(posedge clk)
      tdone == (!dut_ctrl.spare_full && (dut_ctrl.tables_ready != 2'd3)));
  assume property (@(posedge clk) credit == (dut_ctrl.credits < 5'(PRS_DQ_CREDITS)));
`endif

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
  wire [31:0] s5_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_lut_ctrl #(
      .TC_W        (PRS_TC_W),
      .QUARTERS    (QUARTERS),
      .CREDITS     (PRS_DQ_CREDITS),
      .ROW_W       (ROW_W),
      .WORD_INDEX_W(WORD_INDEX_W),
      .ACC_ADDR_W  (ACC_ADDR_W),
      .CORRECT     (0)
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
      .prs_lut_r0_s5       (),
      .prs_lut_lane0_s5    (s5_unused[24:22]),
      .prs_lut_nrows_s5    (s5_unused[26:25]),
      .prs_lut_new_a_s5    (s5_unused[27]),
      .prs_lut_straddle_s5 (s5_unused[28]),
      .prs_lut_write_a_s5  (s5_unused[29]),
      .prs_lut_write_b_s5  (s5_unused[30]),
      .prs_lut_read_s5     (s5_unused[31]),
      .prs_lut_addr_a_s5   (),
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

  // LANE ROWS LANDED
  reg  [TILE_W-1:0] land_tile;
  reg  [ ROW_W-1:0] land_row;
  wire [ POS_W-1:0] land_at = {land_tile, land_row};
  wire [ POS_W-1:0] land_after = next_row(land_at);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_tile <= {TILE_W{1'b0}};
      land_row  <= {ROW_W{1'b0}};
    end else if (wr_done) begin
      {land_tile, land_row} <= land_after;
    end
  end

  // READ ORDER
  // Every tile is read batch times, each token pass in QUARTERS quarter
  // passes, each quarter pass over its lane rows in order. The order is
  // followed at s1, where the read address meets the buffer.
  reg [TILE_W-1:0] read_tile;
  reg [2:0] read_pass;
  reg [1:0] read_quarter;
  reg [ROW_W-1:0] read_row;
  reg valid_s2;
  reg tagged_s2;
  reg bank_s2;
  reg [2:0] pass_s2;
  reg [1:0] part_s2;

  wire [READ_W-1:0] read_at = {read_tile, read_pass, read_quarter, read_row};
  wire [READ_W-1:0] read_after = next_read(read_at);
  wire read_tile_end = (read_after[READ_W-1-:TILE_W] != read_tile);
  wire tagged_s1 = (data_of({read_tile, read_row}) != {LROW_W{1'b0}});
  wire [USED_W-1:0] want = tagged_s2 ? USED_W'(part_s2) + 1'b1 : {USED_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tile    <= {TILE_W{1'b0}};
      read_pass    <= 3'd0;
      read_quarter <= 2'd0;
      read_row     <= {ROW_W{1'b0}};
      valid_s2     <= 1'b0;
    end else begin
      valid_s2 <= rd_valid_s1;
      if (rd_valid_s1) begin
        {read_tile, read_pass, read_quarter, read_row} <= read_after;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid_s1) begin
      tagged_s2 <= tagged_s1;
      bank_s2   <= read_row[0];
      pass_s2   <= read_pass;
      part_s2   <= read_quarter;
    end
  end

  // TAG STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_state <= TAG_IDLE;
    end else begin
      if (pick_now) begin
        tag_state <= TAG_QUEUED;
      end else if (wr_done && (tag_state == TAG_QUEUED) && (land_at == {tag_tile, tag_row})) begin
        tag_state <= TAG_RAM;
      end else if (rd_valid_s1 && (tag_state == TAG_RAM) && (read_tile == tag_tile) && read_tile_end) begin
        tag_state <= TAG_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_now) begin
      tag_tile <= write_tile;
      tag_row  <= write_row;
    end
  end

  // PROPERTIES
  // Each has a concurrent assertion of the same check in the bound checkers.
  a_write_order :
  assert property (@(posedge clk)
      !(rst_n && wr_push) || ((wr_half == write_tile[0]) && (wr_row == write_row)
      && (write_tile != tc_count)));
  a_read_order :
  assert property (@(posedge clk)
      !(rst_n && rd_valid_s1) || ((rd_half_s1 == read_tile[0]) && (rd_row_s1 == read_row)
      && (read_tile != tc_count)));
  // Tiles are counted modulo 4 and at most two are in flight, so the landed
  // position is one or two tiles ahead, or in the read tile past the row.
  a_read_written :
  assert property (@(posedge clk)
      !(rst_n && rd_valid_s1) || (land_tile - read_tile == 2'd1) || (land_tile - read_tile == 2'd2)
      || ((land_tile == read_tile) && (read_row < land_row)));
  a_read_quarter :
  assert property (@(posedge clk) !(rst_n && valid_s2) || (quarter_s2 == part_s2));
  a_read_data :
  assert property (@(posedge clk) !(rst_n && valid_s2) || (rd_data_s2 == want));

  // INVARIANTS
`ifndef PRS_FORMAL_NO_INVARIANTS
  `include "prs_lut_tilebuf_invariants.svh"
`endif

  // REACHABILITY
  // A half is reused once a tile with batch above 1 was released from it.
  reg [1:0] replayed_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replayed_out <= 2'b00;
    end else if (rd_valid_s1 && read_tile_end && (batch_of(read_tile) != 4'd1)) begin
      replayed_out[read_tile[0]] <= 1'b1;
    end
  end

  reg tag_reused;

  always @(posedge clk) begin
    if (pick_now) begin
      tag_reused <= replayed_out[write_tile[0]];
    end
  end

  c_bank_conflict :
  cover property (@(posedge clk) rst_n && rd_valid_s1 && (dut_buf.queue_count != 2'd0) && !wr_done);
  c_replay :
  cover property (@(posedge clk) rst_n && valid_s2 && tagged_s2 && (pass_s2 == 3'd1));
  c_replay_last_quarter :
  cover property (@(posedge clk)
      rst_n && valid_s2 && tagged_s2 && (pass_s2 == 3'd1) && (part_s2 == LAST_QUARTER));

  // With four quarters this lies about 100 cycles out, beyond the cover run.
  generate
    if (QUARTERS == 1) begin : g_reuse
      c_reuse_replay :
      cover property (@(posedge clk)
          rst_n && valid_s2 && tagged_s2 && tag_reused && (pass_s2 == 3'd1));
    end
  endgenerate

endmodule
