// Formal harness of the weight decoder up to its gearbox pushes.
module prs_dec_formal #(
    parameter integer BUILD_R    = 0,
    parameter integer LANES      = 96,
    parameter integer MAX_ROWS   = 4,
    parameter integer TAGS       = 1,   // 0 leaves out the data check of the pushes
    parameter integer INVARIANTS = 0,   // induction stage, 0 for the bounded runs
    parameter integer TILE_W     = 3
) (
    input wire clk,
    input wire rst_n,

    // tile command choices
    input wire       tc_valid,
    input wire [1:0] tc_pack,
    input wire [6:0] tc_groups,
    input wire [2:0] tc_rows,
    input wire [2:0] tc_lrows,
    input wire [3:0] tc_wt_beats,
    input wire       tc_ms,
    input wire       tc_mo,
    input wire       tc_mr,
    input wire       tc_job_last,
    input wire       tc_slot,

    // stream and sinks
    input wire wf_valid,
    input wire lr_ready,
    input wire sc_ready,
    input wire of_ready,
    input wire rs_ready,

    // held constant by assumption, because read_slang drops the anyconst attribute
    input wire [TILE_W-1:0] track_tile1,
    input wire [       2:0] track_row1,
    input wire [       6:0] track_group1,
    input wire [TILE_W-1:0] track_tile2,
    input wire [       2:0] track_row2,
    input wire [       6:0] track_group2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = 32;
  localparam integer TILES = 1 << TILE_W;
  localparam [1:0] TAG1 = PRS_TRIT_POS;  // first trit of the first tagged group
  localparam [1:0] TAG2 = PRS_TRIT_NEG;  // first trit of the second

  // HELD CHOICES
  // Key 0 is the first tagged group and key 1 the second, which comes later.
  localparam integer TRACK_COUNT = 2;
  localparam integer TRACK_W = TILE_W + 10;

  wire [TRACK_COUNT*TRACK_W-1:0] track_keys = {
    track_tile2, track_row2, track_group2, track_tile1, track_row1, track_group1
  };

  `include "prs_formal_track.svh"

  // TILE COMMANDS
  reg [TILE_W-1:0] tc_count;  // tile commands taken
  reg job_open;  // the last tile taken was not the last of its job
  reg open_slot;
  wire tc_ready;
  wire tc_fire = tc_valid && tc_ready;
  wire tc_packed = (tc_groups <= 7'd32);
  wire [7:0] tc_gpb = (tc_pack == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                      (tc_pack == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
  wire [9:0] tc_groups_total = {7'd0, tc_rows} * {3'd0, tc_groups};
  wire [11:0] tc_wt_groups = {8'd0, tc_wt_beats} * {4'd0, tc_gpb};
  wire [11:0] tc_wt_groups_less = tc_wt_groups - {4'd0, tc_gpb};
  wire [4:0] tc_lrows_x3 = {2'd0, tc_lrows} + {1'd0, tc_lrows, 1'b0};

  assume property (@(posedge clk) tc_pack != 2'd3);
  assume property (@(posedge clk) (tc_groups != 7'd0) && (tc_groups <= 7'd96));
  assume property (@(posedge clk) (tc_rows != 3'd0) && (tc_rows <= MAX_ROWS));
  assume property (@(posedge clk)
      (tc_wt_beats != 4'd0) && (tc_wt_groups >= {2'd0, tc_groups_total}) &&
      (tc_wt_groups_less < {2'd0, tc_groups_total}));
  assume property (@(posedge clk)
      tc_packed ? ((tc_lrows_x3 >= {2'd0, tc_rows}) && (tc_lrows_x3 < {2'd0, tc_rows} + 5'd3)) :
                  (tc_lrows == tc_rows));
  assume property (@(posedge clk) BUILD_R != 0 || (!tc_mo && !tc_mr));
  assume property (@(posedge clk) !job_open || (tc_slot == open_slot));

  // The symbols sit inside their tiles.
  assume property (@(posedge clk)
      !(tc_valid && tc_count == track_tile1) || ((track_row1 < tc_rows) && (track_group1 < tc_groups)));
  assume property (@(posedge clk)
      !(tc_valid && tc_count == track_tile2) || ((track_row2 < tc_rows) && (track_group2 < tc_groups)));

  // Tile indices start at reset and stay below the counter range.
  assume property (@(posedge clk) !tc_valid || (tc_count != TILES - 1));

  // A command offered and not taken stays offered unchanged.
  reg tc_held;
  reg [PRS_TC_W-1:0] tc_last;
  wire [PRS_TC_W-1:0] tc_word;

  assume property (@(posedge clk) !tc_held || (tc_valid && (tc_word == tc_last)));

  assign tc_word = {
    {9'd0, tc_wt_beats},  // WT_BEATS
    {5'd0, tc_mr},  // MR_BEATS
    {3'd0, tc_mo},  // MO_BEATS
    {4'd0, tc_ms},  // MS_BEATS
    tc_job_last,  // JOB_LAST
    !job_open,  // JOB_FIRST
    2'b11,  // RB_FIRST, RB_LAST
    4'd1,  // BATCH
    PRS_SCALE_TENSOR,
    tc_pack,
    {6'd0, tc_lrows},  // LROWS
    tc_packed,
    tc_groups,
    {tc_groups, 2'b00},  // KW
    15'd0,  // K0
    7'd0,  // SLICE
    {6'd0, tc_rows},  // ROWS
    8'd0,  // RB
    tc_slot
  };

  // Harness copies of each tile, read by the stream and the lane-row side.
  reg [1:0] tile_pack[0:TILES-1];
  reg [6:0] tile_groups[0:TILES-1];
  reg [2:0] tile_rows[0:TILES-1];
  reg [3:0] tile_wt_beats[0:TILES-1];
  reg tile_ms[0:TILES-1];
  reg tile_mo[0:TILES-1];
  reg tile_mr[0:TILES-1];
  reg tile_last[0:TILES-1];
  reg tile_slot[0:TILES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_count  <= {TILE_W{1'b0}};
      job_open  <= 1'b0;
      open_slot <= 1'b0;
      tc_held   <= 1'b0;
    end else begin
      tc_held <= tc_valid && !tc_ready;
      if (tc_fire) begin
        tc_count  <= tc_count + 1'b1;
        job_open  <= !tc_job_last;
        open_slot <= tc_slot;
      end
    end
  end

  always @(posedge clk) begin
    tc_last <= tc_word;
    if (tc_fire) begin
      tile_pack[tc_count]     <= tc_pack;
      tile_groups[tc_count]   <= tc_groups;
      tile_rows[tc_count]     <= tc_rows;
      tile_wt_beats[tc_count] <= tc_wt_beats;
      tile_ms[tc_count]       <= tc_ms;
      tile_mo[tc_count]       <= tc_mo;
      tile_mr[tc_count]       <= tc_mr;
      tile_last[tc_count]     <= tc_job_last;
      tile_slot[tc_count]     <= tc_slot;
    end
  end

  // BEAT STREAM
  // Scale, offset and residual beats are zero, which every check accepts.
  // Weight groups are zero trits except the two tagged ones.
  reg [TILE_W-1:0] beat_tile;
  reg scale_done;
  reg offset_done;
  reg resid_done;
  reg [3:0] beat_index;  // weight beat within the tile
  reg beat_held;

  wire [1:0] part_pack = tile_pack[beat_tile];
  wire [7:0] part_gpb = (part_pack == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                        (part_pack == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
  wire scale_now = tile_ms[beat_tile] && !scale_done;
  wire offset_now = !scale_now && tile_mo[beat_tile] && !offset_done;
  wire resid_now = !scale_now && !offset_now && tile_mr[beat_tile] && !resid_done;
  wire weight_now = !scale_now && !offset_now && !resid_now;
  wire beat_tile_end = weight_now && (beat_index + 4'd1 == tile_wt_beats[beat_tile]);
  wire beat_ready;
  wire beat_offer = wf_valid && (beat_tile != tc_count);
  wire beat_fire = beat_offer && beat_ready;
  wire [11:0] beat_base = {8'd0, beat_index} * {4'd0, part_gpb};

  wire [9:0] track_pos1 = {7'd0, track_row1} * {3'd0, tile_groups[track_tile1]} + {3'd0, track_group1};
  wire [9:0] track_pos2 = {7'd0, track_row2} * {3'd0, tile_groups[track_tile2]} + {3'd0, track_group2};
  wire [11:0] offset1 = {2'd0, track_pos1} - beat_base;
  wire [11:0] offset2 = {2'd0, track_pos2} - beat_base;
  wire in_beat1 = weight_now && (beat_tile == track_tile1) && ({2'd0, track_pos1} >= beat_base) &&
                  (offset1 < {4'd0, part_gpb});
  wire in_beat2 = weight_now && (beat_tile == track_tile2) && ({2'd0, track_pos2} >= beat_base) &&
                  (offset2 < {4'd0, part_gpb});
  wire [PRS_BEAT_W-1:0] beat_data;

  assume property (@(posedge clk) !beat_held || wf_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_tile   <= {TILE_W{1'b0}};
      scale_done  <= 1'b0;
      offset_done <= 1'b0;
      resid_done  <= 1'b0;
      beat_index  <= 4'd0;
      beat_held   <= 1'b0;
    end else begin
      beat_held <= beat_offer && !beat_ready;
      if (beat_fire) begin
        if (beat_tile_end) begin
          beat_tile   <= beat_tile + 1'b1;
          scale_done  <= 1'b0;
          offset_done <= 1'b0;
          resid_done  <= 1'b0;
          beat_index  <= 4'd0;
        end else if (scale_now) begin
          scale_done <= 1'b1;
        end else if (offset_now) begin
          offset_done <= 1'b1;
        end else if (resid_now) begin
          resid_done <= 1'b1;
        end else begin
          beat_index <= beat_index + 4'd1;
        end
      end
    end
  end

  prs_dec_formal_beat u_beat (
      .weight(weight_now),
      .pack  (part_pack),
      .has1  (in_beat1),
      .index1(offset1[6:0]),
      .has2  (in_beat2),
      .index2(offset2[6:0]),
      .data  (beat_data)
  );

  wire beat_last = beat_tile_end && tile_last[beat_tile];
  wire beat_slot = tile_slot[beat_tile];

  // DESIGN
  wire st_valid;
  wire [7:0] st_code;
  /* verilator lint_off UNUSEDSIGNAL */  // the gearbox proof reads the lane rows
  wire lr_valid;
  wire [PRS_LROW_W-1:0] lr_data;
  wire sc_valid;
  wire of_valid;
  wire rs_valid;
  wire st_slot;
  wire [ADDR_W-1:0] st_loc;
  wire [PRS_BEAT_W-1:0] sc_data;
  wire [PRS_BEAT_W-1:0] of_data;
  wire [PRS_BEAT_W-1:0] rs_data;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_dec #(
      .BUILD_R(BUILD_R),
      .ADDR_W (ADDR_W),
      .LANES  (LANES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_job_info    ({2 * PRS_JI_W{1'b0}}),
      .prs_seq_tc_dec_valid(tc_valid),
      .prs_dec_tc_ready    (tc_ready),
      .prs_seq_tc_dec      (tc_word),
      .prs_wf_valid        (beat_offer),
      .prs_dec_wf_ready    (beat_ready),
      .prs_wf_data         (beat_data),
      .prs_wf_resp         (PRS_RESP_OKAY),
      .prs_wf_last         (beat_last),
      .prs_wf_slot         (beat_slot),
      .prs_dec_lr_valid    (lr_valid),
      .prs_lut_lr_ready    (lr_ready),
      .prs_dec_lr_data     (lr_data),
      .prs_dec_sc_valid    (sc_valid),
      .prs_dq_sc_ready     (sc_ready),
      .prs_dec_sc_data     (sc_data),
      .prs_dec_of_valid    (of_valid),
      .prs_cor_of_ready    (of_ready),
      .prs_dec_of_data     (of_data),
      .prs_dec_rs_valid    (rs_valid),
      .prs_cor_rs_ready    (rs_ready),
      .prs_dec_rs_data     (rs_data),
      .prs_dec_st_valid    (st_valid),
      .prs_dec_st_slot     (st_slot),
      .prs_dec_st_code     (st_code),
      .prs_dec_st_loc      (st_loc),
      .prs_seq_flush       (1'b0)
  );

  // GEARBOX PUSHES
  // The gearbox proof assumes what is asserted here: pushes only when it is
  // ready, whole sub-beats but the last of a tile, the shape on the first
  // push, and the tags, and no other tag, in stream order among the counted
  // groups.
  localparam integer SUBS = PRS_SLICE_GROUPS / LANES;

  wire push = dut.u_gearbox.in_push;
  wire [LANES*PRS_GROUP_W-1:0] push_groups = dut.u_gearbox.in_groups;
  reg [TILE_W-1:0] push_tile;
  reg [9:0] push_done;

  wire [1:0] push_pack = tile_pack[push_tile];
  wire [6:0] push_groups_per_row = tile_groups[push_tile];
  wire [2:0] push_rows = tile_rows[push_tile];
  wire [9:0] push_total = {7'd0, push_rows} * {3'd0, push_groups_per_row};
  wire [9:0] push_left = push_total - push_done;
  wire [7:0] push_beat_groups = (push_pack == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                                (push_pack == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
  wire [7:0] sub_groups = push_beat_groups / SUBS[7:0];
  wire push_last = (push_left <= {2'd0, sub_groups});
  wire [8:0] count = push_last ? push_left[8:0] : {1'b0, sub_groups};

  wire [9:0] push_offset1 = track_pos1 - push_done;
  wire [9:0] push_offset2 = track_pos2 - push_done;
  wire push_has1 = (push_tile == track_tile1) && (track_pos1 >= push_done) &&
                   (push_offset1 < {1'b0, count});
  wire push_has2 = (push_tile == track_tile2) && (track_pos2 >= push_done) &&
                   (push_offset2 < {1'b0, count});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_tile <= {TILE_W{1'b0}};
      push_done <= 10'd0;
    end else if (push) begin
      if (push_last) begin
        push_tile <= push_tile + 1'b1;
        push_done <= 10'd0;
      end else begin
        push_done <= push_done + {2'd0, sub_groups};
      end
    end
  end

  reg [2*LANES-1:0] trits_seen;
  reg [2*LANES-1:0] trits_want;
  reg [2*LANES-1:0] counted;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      trits_seen[2*lane+:2] = push_groups[PRS_GROUP_W*lane+:2];
      trits_want[2*lane+:2] = (push_has1 && push_offset1 == lane) ? TAG1 :
                              (push_has2 && push_offset2 == lane) ? TAG2 : PRS_TRIT_ZERO;
      counted[2*lane+:2] = {2{lane < count}};
    end
  end

  // The stream is legal, so no tile reports an error.
  generate
    if ((INVARIANTS == 0) || (INVARIANTS == 3)) begin : g_pushes
      a_push_ready :
      assert property (@(posedge clk) !(rst_n && push) || dut.u_gearbox.in_ready);
      a_push_count :
      assert property (@(posedge clk) !(rst_n && push) || (dut.u_gearbox.in_count == count));
      a_push_first :
      assert property (@(posedge clk)
          !(rst_n && push) || (dut.u_gearbox.in_first == (push_done == 10'd0)));
      a_push_shape :
      assert property (@(posedge clk)
          !(rst_n && push && push_done == 10'd0) ||
          ((dut.u_gearbox.in_group_count == push_groups_per_row) &&
           (dut.u_gearbox.in_packed == (push_groups_per_row <= 7'd32)) &&
           (dut.u_gearbox.in_rows == {6'd0, push_rows})));
      a_status_clean :
      assert property (@(posedge clk) !(rst_n && st_valid) || (st_code == PRS_ERR_NONE));

      if (TAGS != 0) begin : g_tags
        a_push_tags :
        assert property (@(posedge clk) !(rst_n && push) || ((trits_seen & counted) == trits_want));
      end
    end
  endgenerate

  generate
    if (INVARIANTS != 0) begin : g_invariants
      `include "prs_dec_invariants.svh"
    end
  endgenerate

  // REACHABILITY
  wire change = (tile_pack[track_tile1] != tile_pack[track_tile2]);

  c_both_across_change :
  cover property (@(posedge clk) rst_n && push && push_has2 && change && (track_tile1 != track_tile2));
  c_input_full :
  cover property (@(posedge clk) rst_n && (dut.in_count == 2'd2) && push);
  c_third_tile :
  cover property (@(posedge clk) rst_n && push && push_has2 && (track_tile2 == TILE_W'(2)));

endmodule
