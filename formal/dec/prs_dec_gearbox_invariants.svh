  // INVARIANTS
  // These make the placement properties inductive. They tie the gearbox
  // state to the pushes and lane rows counted here: the shape slots hold the
  // started tiles that have not left, the queue holds the pushed groups that
  // no sub-row has taken, and the watched group sits at one known place.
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
  wire inside_watch = (watch_tile >= started) ||
      ((watch_row < tile_rows[watch_tile]) && (watch_group < tile_groups[watch_tile]));
  wire track_inside_holds = inside1 && inside2 && inside_watch;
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
  wire need_range_holds = (dut.need <= 8'(LANES)) && ((tile_count != 2'd2) || (slot_need_next <= 8'(LANES)));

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

  // WATCHED GROUP IN THE QUEUE
  // The induction follows one group at held stream position rather than the
  // whole queue, so each fact reads a single queue place. Facts over every
  // place did not finish within the time limit.
  function automatic [1:0] tag_code(input [1:0] trit);
    begin
      tag_code = (trit == TAG1) ? 2'd1 : (trit == TAG2) ? 2'd2 : 2'd0;
    end
  endfunction

  wire [TRACK_W-1:0] watch_key = {watch_tile, watch_row, watch_group};
  wire [1:0] watch_code = (watch_key == track_keys[0+:TRACK_W]) ? 2'd1 :
                          (watch_key == track_keys[TRACK_W+:TRACK_W]) ? 2'd2 : 2'd0;

  wire [6:0] watch_groups = tile_groups[watch_tile];
  wire [9:0] watch_pos = {7'd0, watch_row} * {3'd0, (push_tile == watch_tile) ? groups_now : watch_groups} +
                         {3'd0, watch_group};
  wire [9:0] watch_offset = watch_pos - push_done;
  wire in_push_watch = (push_tile == watch_tile) && (watch_pos >= push_done) &&
                       (watch_offset < {1'b0, count});
  wire [9:0] watch_spot = {7'd0, watch_row} * {3'd0, watch_groups} + {3'd0, watch_group};
  wire watch_queued = head_held &&
      (((watch_tile == fire_tile) && (watch_spot >= consumed) && (watch_spot < head_pushed)) ||
       ((watch_tile == next_tile) && (watch_spot < next_pushed)));
  wire [9:0] watch_place = (watch_tile == fire_tile) ? watch_spot - consumed :
                           head_pushed - consumed + watch_spot;

  reg watch_in_queue;
  reg [7:0] watch_slot;  // queue place while in the queue
  wire [7:0] pop_short = dut.pop[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_in_queue <= 1'b0;
      watch_slot     <= 8'd0;
    end else if (push && in_push_watch) begin
      watch_in_queue <= 1'b1;
      watch_slot     <= dut.kept[7:0] + watch_offset[7:0];
    end else if (watch_in_queue) begin
      if (watch_slot < pop_short) begin
        watch_in_queue <= 1'b0;
      end else begin
        watch_slot <= watch_slot - pop_short;
      end
    end
  end

  wire watch_place_holds = (watch_in_queue == watch_queued) &&
      (!watch_in_queue || (({2'd0, watch_slot} == watch_place) && ({1'b0, watch_slot} < queue_count)));
  // The first trits are gathered before the variable select, so the other
  // bits of each group stay out of the proof.
  reg [2*CAP-1:0] queue_trits;
  integer place;

  always @(*) begin
    for (place = 0; place < CAP; place = place + 1) begin
      queue_trits[2*place+:2] = dut.queue[GW*place+:2];
    end
  end

  wire [1:0] watch_queue_trit = queue_trits[2*watch_slot+:2];
  wire watch_queue_holds = !watch_in_queue || (tag_code(watch_queue_trit) == watch_code);

  // SHIFT LEMMAS
  // One place through the pop shift and one lane through the push shift.
  // Without them the queue stage at 96 lanes reasons about shifters of 192
  // places and took about 9 minutes.
  reg [2*CAP-1:0] next_trits;
  reg [2*LANES-1:0] push_trits;

  always @(*) begin
    for (place = 0; place < CAP; place = place + 1) begin
      next_trits[2*place+:2] = dut.queue_next[GW*place+:2];
    end
    for (place = 0; place < LANES; place = place + 1) begin
      push_trits[2*place+:2] = groups[GW*place+:2];
    end
  end

  wire [8:0] kept_full = dut.kept;
  wire [8:0] pop_full = dut.pop;
  wire [7:0] pop_place = watch_slot - pop_full[7:0];
  wire [7:0] push_place = kept_full[7:0] + watch_offset[7:0];
  wire shift_pop_holds = !((queue_count <= 9'(CAP)) && ({1'b0, watch_slot} < queue_count) &&
      (pop_full <= 9'(LANES)) && ({1'b0, watch_slot} >= pop_full)) ||
      (next_trits[2*pop_place+:2] == queue_trits[2*watch_slot+:2]);
  wire shift_push_holds = !((watch_offset < 10'(LANES)) && ({1'b0, kept_full} + watch_offset < 10'(CAP))) ||
      (next_trits[2*push_place+:2] == push_trits[2*watch_offset[6:0]+:2]);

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

  // WATCHED GROUP AND LANE IN THE LANE ROWS
  // The watched group shows its own tag, or none, in its lane, and the
  // watched lane shows no tag in a lane row where no group falls on it. Over
  // every choice of group and lane these two are the placement checks.
  wire watch_packed = (watch_groups <= 7'd32);
  wire [2:0] watch_lrow = !watch_packed ? watch_row : (watch_row >= 3'd6) ? 3'd2 :
                          (watch_row >= 3'd3) ? 3'd1 : 3'd0;
  wire [2:0] watch_third = watch_row - {watch_lrow[1:0], 1'b0} - watch_lrow;
  wire [6:0] watch_at = !watch_packed ? watch_group : {watch_third[1:0], watch_group[4:0]};

  // A packed lane row holds rows 3 * index to 3 * index + 2, one per lane third.
  function automatic lane_used(input [6:0] row_groups, input [2:0] rows, input [2:0] index,
                               input [6:0] lane);
    reg [4:0] row;
    begin
      row = {2'd0, index} + {1'd0, index, 1'b0} + {3'd0, lane[6:5]};
      lane_used = (row_groups > 7'd32) ? (lane < row_groups) :
                  (((lane[4:0] < row_groups[4:0]) || (row_groups == 7'd32)) && (row < {2'd0, rows}));
    end
  endfunction

  wire watch_row_out = (tile0 == watch_tile) && (index0 == watch_lrow);
  wire watch_row_skid = (tile1 == watch_tile) && (index1 == watch_lrow);
  wire watch_row_build = (build_tile == watch_tile) && (build_row == watch_lrow);
  wire lane_used_out = lane_used(groups0, rows0, index0, watch_lane);
  wire lane_used_skid = lane_used(groups1, rows1, index1, watch_lane);
  wire lane_used_build = lane_used(tile_groups[build_tile], tile_rows[build_tile], build_row, watch_lane);

  reg [2*PRS_SLICE_GROUPS-1:0] out_trits;
  reg [2*LANES-1:0] skid_trits;
  integer trit_lane;

  always @(*) begin
    for (trit_lane = 0; trit_lane < PRS_SLICE_GROUPS; trit_lane = trit_lane + 1) begin
      out_trits[2*trit_lane+:2] = lr_data[GW*trit_lane+:2];
    end
    for (trit_lane = 0; trit_lane < LANES; trit_lane = trit_lane + 1) begin
      skid_trits[2*trit_lane+:2] = dut.skid[GW*trit_lane+:2];
    end
  end

  wire [1:0] out_watch = tag_code(out_trits[2*watch_at+:2]);
  wire [1:0] out_lane = tag_code(out_trits[2*watch_lane+:2]);
  wire [1:0] skid_watch = tag_code(skid_trits[2*watch_at+:2]);
  wire [1:0] skid_lane = tag_code(skid_trits[2*watch_lane+:2]);

  wire out_watch_holds = !lr_valid || !watch_row_out || (out_watch == watch_code);
  wire out_lane_holds = !lr_valid || lane_used_out || (out_lane == 2'd0);
  wire skid_watch_holds = !full_skid || !watch_row_skid || (skid_watch == watch_code);
  wire skid_lane_holds = !full_skid || lane_used_skid || (skid_lane == 2'd0);

  // With sub-rows, the sub-rows built so far of the lane row in progress:
  // the first in the skid while a lane row is offered, all of them in the
  // lane row register otherwise.
  wire [1:0] part_watch = (skid_valid && (watch_at < 7'(LANES))) ? skid_watch : out_watch;
  wire [1:0] part_lane = (skid_valid && (watch_lane < 7'(LANES))) ? skid_lane : out_lane;
  wire watch_built = ({5'd0, sub_row} > watch_at / 7'(LANES));
  wire lane_built = ({5'd0, sub_row} > watch_lane / 7'(LANES));
  wire part_watch_holds = (SUBS == 1) || !watch_row_build || !watch_built || (part_watch == watch_code);
  wire part_lane_holds = (SUBS == 1) || !lane_built || lane_used_build || (part_lane == 2'd0);

  // STAGES
  // Stage 0 proves the shape facts by induction on their own, and each later
  // stage takes the facts of the stages before it as an assumption. Stage 1
  // proves the scalar facts: where the watched group sits in the queue, which
  // lane rows are in flight, and the order and tile-end checks. Stage 2
  // proves that the queue place of the watched group holds its tag, and
  // stage 3 the lane rows and the checks on the watched group and lane.
  // Taking a fact as an assumption is sound once an earlier stage has shown
  // that every reachable state meets it. Stage 4 has the placement checks
  // over whole lane rows, for bounded runs and covers. Stage 5 proves the
  // shift lemmas, which hold in every state, so stage 2 may assume them.
  wire shape_facts = tiles_legal_holds && track_inside_holds && push_done_holds && tile_count_holds &&
      shape_pointers_holds && shape_head_holds && shape_next_holds && need_head_holds &&
      need_next_holds && need_range_holds && head_idle_holds && head_rows_holds && sub_row_holds && queue_count_holds &&
      tile_order_holds;
  wire place_facts = watch_place_holds && row_position_holds && seen1_holds && skid_behind_holds &&
      (!lr_valid || (lr_tile_end == row_tile_end)) && (!full_skid || (dut.skid_tile_end == end1));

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
      i_need_range :
      assert property (@(posedge clk) !rst_n || need_range_holds);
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

    if ((STAGE >= 1) && (STAGE <= 3)) begin : g_shape_known
      u_shape_facts :
      assume property (@(posedge clk) !rst_n || shape_facts);
    end

    if ((STAGE == 2) || (STAGE == 3)) begin : g_place_known
      u_place_facts :
      assume property (@(posedge clk) !rst_n || place_facts);
    end

    if (STAGE == 1) begin : g_place_stage
      i_watch_place :
      assert property (@(posedge clk) !rst_n || watch_place_holds);
      i_row_position :
      assert property (@(posedge clk) !rst_n || row_position_holds);
      i_seen1 :
      assert property (@(posedge clk) !rst_n || seen1_holds);
      i_skid_behind :
      assert property (@(posedge clk) !rst_n || skid_behind_holds);
      i_skid_end :
      assert property (@(posedge clk) !rst_n || !full_skid || (dut.skid_tile_end == end1));
      a_tag_order :
      assert property (@(posedge clk) !(rst_n && lr_fire && here2) || seen1 || here1);
      a_row_from_tile :
      assert property (@(posedge clk)
          !(rst_n && lr_valid) || (row_tile != push_tile) || (push_done != 10'd0));
      a_row_tile_end :
      assert property (@(posedge clk) !(rst_n && lr_valid) || (lr_tile_end == row_tile_end));
    end

    if (STAGE == 5) begin : g_shift_stage
      l_shift_pop :
      assert property (@(posedge clk) !rst_n || shift_pop_holds);
      l_shift_push :
      assert property (@(posedge clk) !rst_n || shift_push_holds);
    end

    if (STAGE == 2) begin : g_queue_stage
      u_shift_lemmas :
      assume property (@(posedge clk) !rst_n || (shift_pop_holds && shift_push_holds));
      i_watch_queue :
      assert property (@(posedge clk) !rst_n || watch_queue_holds);
    end

    if (STAGE == 3) begin : g_row_stage
      u_queue_facts :
      assume property (@(posedge clk) !rst_n || watch_queue_holds);
      i_out_watch :
      assert property (@(posedge clk) !rst_n || out_watch_holds);
      i_out_lane :
      assert property (@(posedge clk) !rst_n || out_lane_holds);
      i_skid_watch :
      assert property (@(posedge clk) !rst_n || skid_watch_holds);
      i_skid_lane :
      assert property (@(posedge clk) !rst_n || skid_lane_holds);
      i_part_watch :
      assert property (@(posedge clk) !rst_n || part_watch_holds);
      i_part_lane :
      assert property (@(posedge clk) !rst_n || part_lane_holds);
      a_watch_placed :
      assert property (@(posedge clk)
          !(rst_n && lr_fire && watch_row_out) || (out_watch == watch_code));
      a_lane_free :
      assert property (@(posedge clk) !(rst_n && lr_fire && !lane_used_out) || (out_lane == 2'd0));
    end
  endgenerate
