// Formal harness of the lane-row gearbox: pushes of decoded groups with two tagged ones.
module prs_dec_gearbox_formal #(
    parameter integer LANES    = 96,
    parameter integer MAX_ROWS = 4,
    parameter integer MAX_GROUPS = 96,
    parameter integer STAGE = 4,  // proof stage, see STAGES
    parameter integer TILE_W   = 3
) (
    input wire clk,
    input wire rst_n,

    // push choices, the shape counts only on a tile's first push
    input wire               push,
    input wire [        1:0] new_pack,
    input wire [        6:0] new_groups,
    input wire [        2:0] new_rows,
    input wire [2*LANES-1:0] spare,       // trit bits of the groups past the count
    input wire               lr_ready,

    // held constant by assumption, because read_slang drops the anyconst attribute
    input wire [TILE_W-1:0] track_tile1,
    input wire [       2:0] track_row1,
    input wire [       6:0] track_group1,
    input wire [TILE_W-1:0] track_tile2,
    input wire [       2:0] track_row2,
    input wire [       6:0] track_group2,

    // watched group and lane of the induction, held the same way
    input wire [TILE_W-1:0] watch_tile,
    input wire [       2:0] watch_row,
    input wire [       6:0] watch_group,
    input wire [       6:0] watch_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUBS = PRS_SLICE_GROUPS / LANES;
  localparam integer TILES = 1 << TILE_W;
  localparam [1:0] TAG1 = PRS_TRIT_POS;
  localparam [1:0] TAG2 = PRS_TRIT_NEG;

  // HELD CHOICES
  // Key 0 is the first tagged group and key 1 the second, which comes later.
  localparam integer TRACK_COUNT = 2;
  localparam integer TRACK_W = TILE_W + 10;

  wire [TRACK_COUNT*TRACK_W-1:0] track_keys = {
    track_tile2, track_row2, track_group2, track_tile1, track_row1, track_group1
  };

  `include "prs_formal_track.svh"

  // The watched group and lane need no order, so they are held here.
  reg [TILE_W+16:0] watch_held;

  always @(posedge clk) begin
    watch_held <= {watch_tile, watch_row, watch_group, watch_lane};
  end

  assume property (@(posedge clk)
      !init_done || ({watch_tile, watch_row, watch_group, watch_lane} == watch_held));

  // TILES
  // A tile's shape is chosen at its first push. Every push but the last of a
  // tile carries a whole sub-beat of its packing, as the decoder sends them.
  reg [TILE_W-1:0] push_tile;
  reg [9:0] push_done;  // groups of the tile pushed so far
  reg [1:0] tile_pack[0:TILES-1];
  reg [6:0] tile_groups[0:TILES-1];
  reg [2:0] tile_rows[0:TILES-1];

  wire first = (push_done == 10'd0);
  wire [1:0] pack_now = first ? new_pack : tile_pack[push_tile];
  wire [6:0] groups_now = first ? new_groups : tile_groups[push_tile];
  wire [2:0] rows_now = first ? new_rows : tile_rows[push_tile];
  wire packed_now = (groups_now <= 7'd32);
  wire [9:0] total_now = {7'd0, rows_now} * {3'd0, groups_now};
  wire [9:0] left_now = total_now - push_done;
  wire [7:0] beat_groups = (pack_now == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                           (pack_now == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
  wire [7:0] sub_groups = beat_groups / SUBS[7:0];
  wire [8:0] count = (left_now <= {2'd0, sub_groups}) ? left_now[8:0] : {1'b0, sub_groups};
  wire tile_last_push = (left_now <= {2'd0, sub_groups});
  wire in_ready;

  assume property (@(posedge clk) new_pack != 2'd3);
  assume property (@(posedge clk) (new_groups != 7'd0) && (new_groups <= MAX_GROUPS));
  assume property (@(posedge clk) (new_rows != 3'd0) && (new_rows <= MAX_ROWS));
  assume property (@(posedge clk) !push || in_ready);
  assume property (@(posedge clk) !(push && first) || (push_tile != TILES - 1));
  assume property (@(posedge clk)
      !(push && first && push_tile == track_tile1) ||
      ((track_row1 < new_rows) && (track_group1 < new_groups)));
  assume property (@(posedge clk)
      !(push && first && push_tile == track_tile2) ||
      ((track_row2 < new_rows) && (track_group2 < new_groups)));
  assume property (@(posedge clk)
      !(push && first && push_tile == watch_tile) ||
      ((watch_row < new_rows) && (watch_group < new_groups)));
  assume property (@(posedge clk) watch_lane < 7'(PRS_SLICE_GROUPS));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_tile <= {TILE_W{1'b0}};
      push_done <= 10'd0;
    end else if (push) begin
      if (tile_last_push) begin
        push_tile <= push_tile + 1'b1;
        push_done <= 10'd0;
      end else begin
        push_done <= push_done + {2'd0, sub_groups};
      end
    end
  end

  always @(posedge clk) begin
    if (push && first) begin
      tile_pack[push_tile]   <= new_pack;
      tile_groups[push_tile] <= new_groups;
      tile_rows[push_tile]   <= new_rows;
    end
  end

  // Stream positions of the symbols within their tiles.
  wire [9:0] track_pos1 = {7'd0, track_row1} * {3'd0, (push_tile == track_tile1) ? groups_now :
                                                       tile_groups[track_tile1]} + {3'd0, track_group1};
  wire [9:0] track_pos2 = {7'd0, track_row2} * {3'd0, (push_tile == track_tile2) ? groups_now :
                                                       tile_groups[track_tile2]} + {3'd0, track_group2};
  wire [9:0] offset1 = track_pos1 - push_done;
  wire [9:0] offset2 = track_pos2 - push_done;
  wire in_push1 = (push_tile == track_tile1) && (track_pos1 >= push_done) && (offset1 < {1'b0, count});
  wire in_push2 = (push_tile == track_tile2) && (track_pos2 >= push_done) && (offset2 < {1'b0, count});

  reg [LANES*PRS_GROUP_W-1:0] groups;
  integer lane;

  always @(*) begin
    groups = {LANES * PRS_GROUP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane >= count) begin
        groups[PRS_GROUP_W*lane+:2] = spare[2*lane+:2];
      end else if (in_push1 && (offset1 == lane)) begin
        groups[PRS_GROUP_W*lane+:2] = TAG1;
      end else if (in_push2 && (offset2 == lane)) begin
        groups[PRS_GROUP_W*lane+:2] = TAG2;
      end
    end
  end

  // DESIGN
  wire lr_valid;
  wire [PRS_LROW_W-1:0] lr_data;
  wire lr_tile_end;
  /* verilator lint_off UNUSEDSIGNAL */
  wire skid_valid;
  wire [8:0] queue_count;
  wire [1:0] tile_count;
  wire [1:0] sub_row;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_dec_gearbox #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (1'b0),
      .in_push       (push),
      .in_ready      (in_ready),
      .in_groups     (groups),
      .in_count      (count),
      .in_first      (first),
      .in_group_count(groups_now),
      .in_packed     (packed_now),
      .in_rows       ({6'd0, rows_now}),
      .lr_valid      (lr_valid),
      .lr_ready      (lr_ready),
      .lr_data       (lr_data),
      .lr_tile_end   (lr_tile_end),
      .skid_valid    (skid_valid),
      .queue_count   (queue_count),
      .tile_count    (tile_count),
      .sub_row       (sub_row)
  );

  // LANE ROWS
  reg [TILE_W-1:0] row_tile;
  reg [2:0] row_index;
  reg seen1;
  wire lr_fire = lr_valid && lr_ready;
  wire row_packed = (tile_groups[row_tile] <= 7'd32);
  wire [2:0] row_rows = tile_rows[row_tile];
  wire [2:0] row_lrows = !row_packed ? row_rows : (row_rows >= 3'd7) ? 3'd3 :
                         (row_rows >= 3'd4) ? 3'd2 : 3'd1;
  wire row_tile_end = (row_index + 3'd1 == row_lrows);

  // Lane row and lane of each symbol: three weight rows share a packed lane row.
  wire packed1 = (tile_groups[track_tile1] <= 7'd32);
  wire packed2 = (tile_groups[track_tile2] <= 7'd32);
  wire [2:0] lrow1 = !packed1 ? track_row1 : (track_row1 >= 3'd6) ? 3'd2 : (track_row1 >= 3'd3) ? 3'd1 : 3'd0;
  wire [2:0] lrow2 = !packed2 ? track_row2 : (track_row2 >= 3'd6) ? 3'd2 : (track_row2 >= 3'd3) ? 3'd1 : 3'd0;
  wire [2:0] third1 = track_row1 - {lrow1[1:0], 1'b0} - lrow1;
  wire [2:0] third2 = track_row2 - {lrow2[1:0], 1'b0} - lrow2;
  wire [6:0] lane1 = !packed1 ? track_group1 : {third1[1:0], track_group1[4:0]};
  wire [6:0] lane2 = !packed2 ? track_group2 : {third2[1:0], track_group2[4:0]};
  wire here1 = (row_tile == track_tile1) && (row_index == lrow1);
  wire here2 = (row_tile == track_tile2) && (row_index == lrow2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_tile  <= {TILE_W{1'b0}};
      row_index <= 3'd0;
      seen1     <= 1'b0;
    end else if (lr_fire) begin
      if (row_tile_end) begin
        row_tile  <= row_tile + 1'b1;
        row_index <= 3'd0;
      end else begin
        row_index <= row_index + 3'd1;
      end
      if (here1) begin
        seen1 <= 1'b1;
      end
    end
  end

  reg [PRS_SLICE_GROUPS-1:0] tag1_lanes;
  reg [PRS_SLICE_GROUPS-1:0] tag2_lanes;

  always @(*) begin
    for (lane = 0; lane < PRS_SLICE_GROUPS; lane = lane + 1) begin
      tag1_lanes[lane] = (lr_data[PRS_GROUP_W*lane+:2] == TAG1);
      tag2_lanes[lane] = (lr_data[PRS_GROUP_W*lane+:2] == TAG2);
    end
  end

  wire [PRS_SLICE_GROUPS-1:0] want1 = here1 ? ({{(PRS_SLICE_GROUPS - 1) {1'b0}}, 1'b1} << lane1) :
                                      {PRS_SLICE_GROUPS{1'b0}};
  wire [PRS_SLICE_GROUPS-1:0] want2 = here2 ? ({{(PRS_SLICE_GROUPS - 1) {1'b0}}, 1'b1} << lane2) :
                                      {PRS_SLICE_GROUPS{1'b0}};

  // ORDER AND PLACEMENT
  // Each tag leaves in exactly one lane row and lane, which a lost, doubled
  // or reordered group would break for some choice of the tracked positions.
  // Lane rows come only from pushed tiles, and the tile end tag matches.
  generate
    if (STAGE == 4) begin : g_checks
      a_tag1_placed :
      assert property (@(posedge clk) !(rst_n && lr_fire) || (tag1_lanes == want1));
      a_tag2_placed :
      assert property (@(posedge clk) !(rst_n && lr_fire) || (tag2_lanes == want2));
      a_tag_order :
      assert property (@(posedge clk) !(rst_n && lr_fire && here2) || seen1 || here1);
      a_row_from_tile :
      assert property (@(posedge clk)
          !(rst_n && lr_valid) || (row_tile != push_tile) || (push_done != 10'd0));
      a_row_tile_end :
      assert property (@(posedge clk) !(rst_n && lr_valid) || (lr_tile_end == row_tile_end));
    end
  endgenerate

  `include "prs_dec_gearbox_invariants.svh"

  // REACHABILITY
  // The bounded runs must reach these within their depth: a packing change
  // between the symbols, a full queue, a lane row in the skid, and the third
  // tile, whose shape reuses the first shape slot.
  wire change = (tile_pack[track_tile1] != tile_pack[track_tile2]);

  c_both_across_change :
  cover property (@(posedge clk) rst_n && lr_fire && here2 && change && (track_tile1 != track_tile2));
  c_both_one_row :
  cover property (@(posedge clk) rst_n && lr_fire && here1 && here2);
  c_queue_full :
  cover property (@(posedge clk) rst_n && (queue_count == 9'(2 * LANES)));
  c_skid :
  cover property (@(posedge clk) rst_n && skid_valid && lr_fire);
  c_shape_reuse :
  cover property (@(posedge clk) rst_n && lr_fire && here2 && (track_tile2 == TILE_W'(2)));

endmodule
