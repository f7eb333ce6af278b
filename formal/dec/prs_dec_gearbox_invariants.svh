  // INVARIANTS
  // These make the placement properties inductive. They tie the gearbox
  // state to the pushes and lane rows counted here: the shape slots hold the
  // started tiles that have not left, the queue holds the pushed groups that
  // no sub-row has taken, and each tag sits at exactly one place.
  localparam integer CAP = 2 * LANES;
  localparam integer GW = PRS_GROUP_W;

  reg [TILE_W-1:0] fire_tile;  // tiles whose last lane row was built

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_tile <= {TILE_W{1'b0}};
    end else if (dut.shape_pop) begin
      fire_tile <= fire_tile + 1'b1;
    end
  end

  // Tiles started and held
  wire [TILE_W-1:0] started = push_tile + {{(TILE_W - 1) {1'b0}}, push_done != 10'd0};
  wire [TILE_W-1:0] held_tiles = started - fire_tile;
  wire [TILE_W-1:0] next_tile = fire_tile + 1'b1;

  reg tiles_legal;
  integer t;

  always @(*) begin
    tiles_legal = 1'b1;
    for (t = 0; t < TILES; t = t + 1) begin
      if (t < started) begin
        if ((tile_pack[t] == 2'd3) || (tile_groups[t] == 7'd0) || (tile_groups[t] > MAX_GROUPS) ||
            (tile_rows[t] == 3'd0) || (tile_rows[t] > MAX_ROWS)) begin
          tiles_legal = 1'b0;
        end
      end
    end
  end

  wire tiles_legal_holds = tiles_legal;

  wire [2:0] track_rows1 = tile_rows[track_tile1];
  wire [6:0] track_groups1 = tile_groups[track_tile1];
  wire [2:0] track_rows2 = tile_rows[track_tile2];
  wire [6:0] track_groups2 = tile_groups[track_tile2];
  wire [9:0] push_total = {7'd0, tile_rows[push_tile]} * {3'd0, tile_groups[push_tile]};

  wire inside1 = (track_tile1 >= started) || ((track_row1 < track_rows1) && (track_group1 < track_groups1));
  wire inside2 = (track_tile2 >= started) || ((track_row2 < track_rows2) && (track_group2 < track_groups2));
  wire track_inside_holds = inside1 && inside2;
  wire push_done_holds = (push_done == 10'd0) || ((push_tile != TILES - 1) && (push_done < push_total));

  // SHAPE SLOTS
  wire head_held = (tile_count != 2'd0);

  wire tile_count_holds = ((held_tiles <= TILE_W'(2)) && ({1'b0, tile_count} == held_tiles[2:0]));
  wire shape_pointers_holds = ((dut.shape_wr == started[0]) && (dut.shape_rd == fire_tile[0]));
  wire tile_order_holds = ((fire_tile <= started) &&
      ((push_done == 10'd0) || (fire_tile <= push_tile)));

  wire [6:0] slot_groups_head = dut.shape_groups[dut.shape_rd];
  wire slot_packed_head = dut.shape_packed[dut.shape_rd];
  wire [8:0] slot_rows_head = dut.shape_rows[dut.shape_rd];
  wire [6:0] slot_groups_next = dut.shape_groups[!dut.shape_rd];
  wire slot_packed_next = dut.shape_packed[!dut.shape_rd];
  wire [8:0] slot_rows_next = dut.shape_rows[!dut.shape_rd];
  wire [7:0] slot_need_next = dut.shape_need[!dut.shape_rd];
  wire [6:0] fire_groups = tile_groups[fire_tile];
  wire [2:0] fire_rows = tile_rows[fire_tile];
  wire [6:0] next_groups = tile_groups[next_tile];
  wire [2:0] next_rows = tile_rows[next_tile];

  wire shape_head_holds = !head_held || ((slot_groups_head == fire_groups) &&
      (slot_packed_head == (fire_groups <= 7'd32)) && (slot_rows_head == {6'd0, fire_rows}));
  wire shape_next_holds = (tile_count != 2'd2) || ((slot_groups_next == next_groups) &&
      (slot_packed_next == (next_groups <= 7'd32)) && (slot_rows_next == {6'd0, next_rows}));

  // HEAD TILE PROGRESS
  // Groups of the head tile taken so far: whole lane rows, then the lanes of
  // the sub-rows built in the current lane row.
  wire [8:0] head_rows = slot_rows_head;
  wire [8:0] head_rows_now = dut.rows_now;
  wire [8:0] rows_done = head_rows - head_rows_now;
  wire [6:0] head_groups = dut.head_groups;
  wire head_packed = dut.head_packed;
  wire [1:0] lane_thirds = dut.lr_rows;

  function automatic [9:0] taken_by(input [6:0] groups, input is_packed, input [1:0] thirds,
                                    input [9:0] lanes);
    integer run;
    reg [9:0] reach;
    begin
      if (!is_packed) begin
        taken_by = (lanes < {3'd0, groups}) ? lanes : {3'd0, groups};
      end else begin
        taken_by = 10'd0;
        for (run = 0; run < 3; run = run + 1) begin
          reach = lanes - 10'(32 * run);
          if ((run < thirds) && (lanes > 10'(32 * run))) begin
            taken_by = taken_by + ((reach < {3'd0, groups}) ? reach : {3'd0, groups});
          end
        end
      end
    end
  endfunction

  function automatic [1:0] thirds_of(input is_packed, input [8:0] rows);
    begin
      thirds_of = !is_packed ? 2'd1 : (rows >= 9'd3) ? 2'd3 : rows[1:0];
    end
  endfunction

  wire [9:0] lanes_done = LANES[9:0] * {8'd0, sub_row};
  wire [9:0] row_taken = taken_by(head_groups, head_packed, lane_thirds, lanes_done);
  wire [9:0] sub_taken = taken_by(
      head_groups, head_packed, lane_thirds, lanes_done + LANES[9:0]
  ) - row_taken;
  wire [9:0] next_taken = taken_by(
      slot_groups_next, slot_packed_next, thirds_of(slot_packed_next, slot_rows_next), LANES[9:0]
  );

  // The need of the head sub-row and of the next shape's first sub-row are
  // registered ahead of use.
  wire need_head_holds = !head_held || ({2'd0, dut.need} == sub_taken);
  wire need_next_holds = (tile_count != 2'd2) || ({2'd0, slot_need_next} == next_taken);

  wire [9:0] consumed = rows_done[6:0] * {3'd0, head_groups} + row_taken;
  wire [2:0] build_index = !head_held ? 3'd0 : !head_packed ? rows_done[2:0] :
                           (rows_done >= 9'd6) ? 3'd2 : (rows_done >= 9'd3) ? 3'd1 : 3'd0;

  wire head_idle_holds = head_held || (!dut.in_tile && (sub_row == 2'd0) && (queue_count == 9'd0));
  wire head_rows_holds = !head_held || !dut.in_tile || ((dut.rows_left != 9'd0) &&
      (dut.rows_left < head_rows) && (!head_packed || (rows_done == 9'd3) || (rows_done == 9'd6)));
  wire sub_row_holds = (sub_row <= 2'(SUBS - 1));

  // QUEUE
  wire [9:0] head_total = {7'd0, fire_rows} * {3'd0, fire_groups};
  wire [9:0] next_total = {7'd0, next_rows} * {3'd0, next_groups};
  wire [9:0] head_pushed = (fire_tile == push_tile) ? push_done : head_total;
  wire [9:0] next_pushed = (tile_count != 2'd2) ? 10'd0 : (next_tile == push_tile) ? push_done : next_total;
  wire [9:0] queue_want = !head_held ? 10'd0 : head_pushed - consumed + next_pushed;

  wire queue_count_holds = (queue_count <= 9'(CAP) && (consumed <= head_pushed) &&
      ({1'b0, queue_count} == queue_want));

  // Queue place of each tag, counted from the head tile's first group
  // not taken.
  wire [9:0] spot1 = {7'd0, track_row1} * {3'd0, track_groups1} + {3'd0, track_group1};
  wire [9:0] spot2 = {7'd0, track_row2} * {3'd0, track_groups2} + {3'd0, track_group2};
  wire queued1 = head_held && (((track_tile1 == fire_tile) && (spot1 >= consumed) && (spot1 < head_pushed)) ||
                               ((track_tile1 == next_tile) && (spot1 < next_pushed)));
  wire queued2 = head_held && (((track_tile2 == fire_tile) && (spot2 >= consumed) && (spot2 < head_pushed)) ||
                               ((track_tile2 == next_tile) && (spot2 < next_pushed)));
  wire [9:0] place1 = (track_tile1 == fire_tile) ? spot1 - consumed : head_pushed - consumed + spot1;
  wire [9:0] place2 = (track_tile2 == fire_tile) ? spot2 - consumed : head_pushed - consumed + spot2;

  // Each tag also carries its number in the order of all groups pushed,
  // which stays fixed while the queue moves, and the queue place of a group
  // is its number less the groups popped. This keeps the queue check free of
  // the tile arithmetic, which is left to the scalar invariants.
  reg [11:0] popped;  // groups popped since reset, modulo 4096
  reg [11:0] number1;
  reg [11:0] number2;
  reg in_queue1;
  reg in_queue2;
  wire [11:0] pop_wide = {3'd0, dut.pop};
  wire [11:0] ahead1 = number1 - popped;
  wire [11:0] ahead2 = number2 - popped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped    <= 12'd0;
      in_queue1 <= 1'b0;
      in_queue2 <= 1'b0;
    end else begin
      popped <= popped + pop_wide;
      if (push && in_push1) begin
        in_queue1 <= 1'b1;
      end else if (ahead1 < pop_wide) begin
        in_queue1 <= 1'b0;
      end
      if (push && in_push2) begin
        in_queue2 <= 1'b1;
      end else if (ahead2 < pop_wide) begin
        in_queue2 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (push && in_push1) begin
      number1 <= popped + {3'd0, queue_count} + {2'd0, offset1};
    end
    if (push && in_push2) begin
      number2 <= popped + {3'd0, queue_count} + {2'd0, offset2};
    end
  end

  wire queue_place1_holds = ((in_queue1 == queued1) && (!in_queue1 || (ahead1 == {2'd0, place1})));
  wire queue_place2_holds = ((in_queue2 == queued2) && (!in_queue2 || (ahead2 == {2'd0, place2})));

  // Tag bits of the queue, moved here by the same pop and fill as the queue
  // itself, so that the queue matches them place for place. The order
  // numbers above then tie them to the stream positions.
  reg [CAP-1:0] mark1;
  reg [CAP-1:0] mark2;
  wire [CAP-1:0] fill1 = (push && in_push1) ? ({{(CAP - 1) {1'b0}}, 1'b1} << offset1) : {CAP{1'b0}};
  wire [CAP-1:0] fill2 = (push && in_push2) ? ({{(CAP - 1) {1'b0}}, 1'b1} << offset2) : {CAP{1'b0}};
  wire [CAP-1:0] mark1_popped = mark1 >> dut.pop_short;
  wire [CAP-1:0] mark2_popped = mark2 >> dut.pop_short;
  wire [CAP-1:0] mark1_placed = fill1 << dut.kept_short;
  wire [CAP-1:0] mark2_placed = fill2 << dut.kept_short;

  always @(posedge clk) begin
    mark1 <= (dut.keep_mask & mark1_popped) | (~dut.keep_mask & mark1_placed);
    mark2 <= (dut.keep_mask & mark2_popped) | (~dut.keep_mask & mark2_placed);
  end

  reg [CAP-1:0] queue_mask;
  reg [CAP-1:0] queue_tag1;
  reg [CAP-1:0] queue_tag2;
  reg [CAP-1:0] queue_want1;
  reg [CAP-1:0] queue_want2;
  integer place;

  always @(*) begin
    for (place = 0; place < CAP; place = place + 1) begin
      queue_mask[place]  = (place < queue_count);
      queue_tag1[place]  = (dut.queue[GW*place+:2] == TAG1);
      queue_tag2[place]  = (dut.queue[GW*place+:2] == TAG2);
      queue_want1[place] = in_queue1 && (ahead1 == 12'(place));
      queue_want2[place] = in_queue2 && (ahead2 == 12'(place));
    end
  end

  wire queue_tag1_holds = ((queue_tag1 & queue_mask) == (mark1 & queue_mask));
  wire queue_tag2_holds = ((queue_tag2 & queue_mask) == (mark2 & queue_mask));
  wire mark1_holds = ((mark1 & queue_mask) == (queue_want1 & queue_mask));
  wire mark2_holds = ((mark2 & queue_mask) == (queue_want2 & queue_mask));

  // LANE ROWS IN FLIGHT
  // The offered lane row is the next one counted here, the skid holds the
  // one after it, and the head tile builds the lane row after those.
  function automatic [2:0] lane_rows_of(input [6:0] groups, input [2:0] rows);
    begin
      lane_rows_of = (groups > 7'd32) ? rows : (rows >= 3'd7) ? 3'd3 : (rows >= 3'd4) ? 3'd2 : 3'd1;
    end
  endfunction

  wire [TILE_W-1:0] tile0 = row_tile;
  wire [2:0] index0 = row_index;
  wire [6:0] groups0 = tile_groups[tile0];
  wire [2:0] rows0 = tile_rows[tile0];
  wire [2:0] lane_rows0 = lane_rows_of(groups0, rows0);
  wire end0 = (index0 + 3'd1 == lane_rows0);
  wire [TILE_W-1:0] tile1 = end0 ? tile0 + 1'b1 : tile0;
  wire [2:0] index1 = end0 ? 3'd0 : index0 + 3'd1;
  wire [6:0] groups1 = tile_groups[tile1];
  wire [2:0] rows1 = tile_rows[tile1];
  wire end1 = (index1 + 3'd1 == lane_rows_of(groups1, rows1));
  wire [TILE_W-1:0] tile2 = end1 ? tile1 + 1'b1 : tile1;
  wire [2:0] index2 = end1 ? 3'd0 : index1 + 3'd1;
  wire full_skid = (SUBS == 1) && skid_valid;
  wire [1:0] in_flight = {1'b0, lr_valid} + {1'b0, full_skid};
  wire [TILE_W-1:0] build_tile = (in_flight == 2'd0) ? tile0 : (in_flight == 2'd1) ? tile1 : tile2;
  wire [2:0] build_row = (in_flight == 2'd0) ? index0 : (in_flight == 2'd1) ? index1 : index2;

  wire row_position_holds = ((row_tile <= fire_tile) && (build_tile == fire_tile) &&
      (build_row == build_index) &&
      ((row_tile < started) ? (row_index < lane_rows0) : (row_index == 3'd0)));
  wire past1 = (row_tile > track_tile1) || ((row_tile == track_tile1) && (row_index > lrow1));
  wire seen1_holds = (seen1 == past1);
  wire skid_behind_holds = ((!skid_valid || lr_valid) &&
      ((SUBS == 1) || (!lr_valid || (sub_row == 2'd0) || skid_valid)) &&
      (!skid_valid || (SUBS == 1) || (sub_row == 2'd1)));

  // Tags of each lane row, against the lane row counted for it.
  function automatic [PRS_SLICE_GROUPS-1:0] lanes_of(input [LANES*GW-1:0] data, input [1:0] tag);
    integer lane;
    begin
      lanes_of = {PRS_SLICE_GROUPS{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lanes_of[lane] = (data[GW*lane+:2] == tag);
      end
    end
  endfunction

  wire [PRS_SLICE_GROUPS-1:0] lane_bit1 = {{(PRS_SLICE_GROUPS - 1) {1'b0}}, 1'b1} << lane1;
  wire [PRS_SLICE_GROUPS-1:0] lane_bit2 = {{(PRS_SLICE_GROUPS - 1) {1'b0}}, 1'b1} << lane2;

  wire [PRS_SLICE_GROUPS-1:0] out_want1 = here1 ? lane_bit1 : {PRS_SLICE_GROUPS{1'b0}};
  wire [PRS_SLICE_GROUPS-1:0] out_want2 = here2 ? lane_bit2 : {PRS_SLICE_GROUPS{1'b0}};
  wire skid_here1 = (tile1 == track_tile1) && (index1 == lrow1);
  wire skid_here2 = (tile1 == track_tile2) && (index1 == lrow2);
  wire skid_end = end1;
  wire build_here1 = (build_tile == track_tile1) && (build_row == lrow1);
  wire build_here2 = (build_tile == track_tile2) && (build_row == lrow2);
  wire [LANES*GW-1:0] skid_data = dut.skid;

  wire out_tags_holds = !lr_valid || ((tag1_lanes == out_want1) && (tag2_lanes == out_want2) &&
      (lr_tile_end == row_tile_end));
  wire skid_tags_holds = !full_skid || ((lanes_of(
      skid_data, TAG1
  ) == (skid_here1 ? lane_bit1 : {PRS_SLICE_GROUPS{1'b0}})) && (lanes_of(
      skid_data, TAG2
  ) == (skid_here2 ? lane_bit2 : {PRS_SLICE_GROUPS{1'b0}})) && (dut.skid_tile_end == skid_end));

  // With sub-rows, the sub-rows built so far of the lane row in progress:
  // the first in the skid or the first part, the later ones in their parts.
  genvar part;
  generate
    if ((STAGE == 2) && (SUBS > 1)) begin : g_parts
      for (part = 0; part < SUBS - 1; part = part + 1) begin : g_part
        wire [LANES*GW-1:0] data = (part == 0) ? (skid_valid ? skid_data : lr_data[0+:LANES*GW]) :
                                   lr_data[LANES*GW*part+:LANES*GW];
        wire [PRS_SLICE_GROUPS-1:0] want1 = build_here1 ? (lane_bit1 >> (LANES * part)) : 'd0;
        wire [PRS_SLICE_GROUPS-1:0] want2 = build_here2 ? (lane_bit2 >> (LANES * part)) : 'd0;
        wire [PRS_SLICE_GROUPS-1:0] mask = {{(PRS_SLICE_GROUPS - LANES) {1'b0}}, {LANES{1'b1}}};

        i_part_tags :
        assert property (@(posedge clk) !rst_n || (sub_row <= 2'(part)) || ((lanes_of(
            data, TAG1
        ) == (want1 & mask)) && (lanes_of(
            data, TAG2
        ) == (want2 & mask))));
      end
    end
  endgenerate

  // STAGES
  // Stage 0 proves the shape facts by induction on their own. Stage 1 takes
  // them as an assumption and proves the queue facts, and stage 2 takes both
  // and proves the lane-row facts and the placement checks. Taking a fact as
  // an assumption is sound once an earlier stage has shown that every
  // reachable state meets it. One induction over all of them did not finish
  // within the time limit. Stage 3 has the placement checks alone, for bounded runs
  // and covers.
  wire shape_facts = tiles_legal_holds && track_inside_holds && push_done_holds && tile_count_holds &&
      shape_pointers_holds && shape_head_holds && shape_next_holds && need_head_holds &&
      need_next_holds && head_idle_holds && head_rows_holds && sub_row_holds && queue_count_holds &&
      tile_order_holds;
  wire queue_facts = queue_place1_holds && queue_place2_holds && queue_tag1_holds && queue_tag2_holds &&
      mark1_holds && mark2_holds;

  generate
    if (STAGE == 0) begin : g_shape_stage
      i_tiles_legal :
      assert property (@(posedge clk) !rst_n || tiles_legal_holds);
      i_track_inside :
      assert property (@(posedge clk) !rst_n || track_inside_holds);
      i_push_done :
      assert property (@(posedge clk) !rst_n || push_done_holds);
      i_tile_count :
      assert property (@(posedge clk) !rst_n || tile_count_holds);
      i_shape_pointers :
      assert property (@(posedge clk) !rst_n || shape_pointers_holds);
      i_shape_head :
      assert property (@(posedge clk) !rst_n || shape_head_holds);
      i_shape_next :
      assert property (@(posedge clk) !rst_n || shape_next_holds);
      i_need_head :
      assert property (@(posedge clk) !rst_n || need_head_holds);
      i_need_next :
      assert property (@(posedge clk) !rst_n || need_next_holds);
      i_head_idle :
      assert property (@(posedge clk) !rst_n || head_idle_holds);
      i_head_rows :
      assert property (@(posedge clk) !rst_n || head_rows_holds);
      i_sub_row :
      assert property (@(posedge clk) !rst_n || sub_row_holds);
      i_queue_count :
      assert property (@(posedge clk) !rst_n || queue_count_holds);
      i_tile_order :
      assert property (@(posedge clk) !rst_n || tile_order_holds);
    end

    if ((STAGE == 1) || (STAGE == 2)) begin : g_shape_known
      u_shape_facts :
      assume property (@(posedge clk) !rst_n || shape_facts);
    end

    if (STAGE == 1) begin : g_queue_stage
      i_queue_place1 :
      assert property (@(posedge clk) !rst_n || queue_place1_holds);
      i_queue_place2 :
      assert property (@(posedge clk) !rst_n || queue_place2_holds);
      i_queue_tag1 :
      assert property (@(posedge clk) !rst_n || queue_tag1_holds);
      i_queue_tag2 :
      assert property (@(posedge clk) !rst_n || queue_tag2_holds);
      i_mark1 :
      assert property (@(posedge clk) !rst_n || mark1_holds);
      i_mark2 :
      assert property (@(posedge clk) !rst_n || mark2_holds);
    end

    if (STAGE == 2) begin : g_row_stage
      u_queue_facts :
      assume property (@(posedge clk) !rst_n || queue_facts);
      i_row_position :
      assert property (@(posedge clk) !rst_n || row_position_holds);
      i_seen1 :
      assert property (@(posedge clk) !rst_n || seen1_holds);
      i_skid_behind :
      assert property (@(posedge clk) !rst_n || skid_behind_holds);
      i_out_tags :
      assert property (@(posedge clk) !rst_n || out_tags_holds);
      i_skid_tags :
      assert property (@(posedge clk) !rst_n || skid_tags_holds);
    end
  endgenerate
