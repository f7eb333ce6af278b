// Gearbox from decoded sub-beats to lane rows, one sub-row of LANES lanes per cycle.
module prs_dec_gearbox #(
    parameter integer LANES = 96
) (
    clk,
    rst_n,
    clear,
    in_push,
    in_ready,
    in_groups,
    in_count,
    in_first,
    in_group_count,
    in_packed,
    in_rows,
    lr_valid,
    lr_ready,
    lr_data,
    lr_tile_end,
    skid_valid,
    queue_count,
    tile_count,
    sub_row
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GW = PRS_GROUP_W;
  localparam integer SUBS = PRS_SLICE_GROUPS / LANES;
  localparam integer CAP = 2 * LANES;  // groups held
  localparam integer CNT_W = 9;
  localparam integer POP_W = $clog2(LANES + 1);  // groups one sub-row takes
  localparam integer KEPT_W = $clog2(CAP + 1);  // groups held
  localparam integer RUNS = (LANES == PRS_SLICE_GROUPS) ? 3 : 2;  // lane thirds one sub-row meets
  localparam integer SUB_LANES = LANES * GW;
  localparam [1:0] LAST_SUB = SUBS[1:0] - 2'd1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_push;
  output wire in_ready;
  input wire [SUB_LANES-1:0] in_groups;  // groups 0 to in_count - 1 are valid
  input wire [CNT_W-1:0] in_count;
  input wire in_first;  // first push of a tile, carries its shape
  input wire [6:0] in_group_count;
  input wire in_packed;
  input wire [8:0] in_rows;
  output reg lr_valid;
  input wire lr_ready;
  output wire [PRS_LROW_W-1:0] lr_data;
  output reg lr_tile_end;  // last lane row of a tile
  output reg skid_valid;  // first sub-row of the next lane row waits behind the offered one
  output reg [CNT_W-1:0] queue_count;
  output reg [1:0] tile_count;
  output reg [1:0] sub_row;

  // GROUPS A SUB-ROW TAKES
  function automatic [1:0] row_count(input is_packed, input [8:0] rows);
    begin
      row_count = !is_packed ? 2'd1 : (rows >= 9'd3) ? 2'd3 : rows[1:0];
    end
  endfunction

  // LANE-THIRD RUNS
  // Run r of the sub-row from lane start falls in lane third start / 32 + r.
  // The result is {lanes of the sub-row in the run, lanes of them that take a group}.
  function automatic [15:0] run_lanes(input [6:0] groups, input [1:0] rows, input [7:0] start,
                                      input [1:0] run_index);
    reg [7:0] third;
    reg [8:0] ahead;
    reg [8:0] reach;
    reg [7:0] low;
    reg [7:0] high;
    reg [7:0] used;
    begin
      third = {5'd0, start[7:5]} + {6'd0, run_index};
      ahead = {1'b0, start} - {1'b0, third[2:0], 5'd0};
      low   = ahead[8] ? 8'd0 : ahead[7:0];
      reach = {1'b0, start} + LANES[8:0] - {1'b0, third[2:0], 5'd0};
      high  = reach[8] ? 8'd0 : (reach > 9'd32) ? 8'd32 : reach[7:0];
      if (third >= 8'd3 || high <= low) begin
        used = 8'd0;
        high = low;
      end else if (third >= {6'd0, rows} || {1'b0, groups} <= low) begin
        used = 8'd0;
      end else if ({1'b0, groups} < high) begin
        used = {1'b0, groups} - low;
      end else begin
        used = high - low;
      end
      run_lanes = {high - low, used};
    end
  endfunction

  function automatic [7:0] sub_need(input [6:0] groups, input is_packed, input [1:0] rows,
                                    input [1:0] index);
    reg [7:0] start;
    /* verilator lint_off UNUSEDSIGNAL */  // the need takes only the group count
    reg [15:0] lanes_used;
    /* verilator lint_on UNUSEDSIGNAL */
    integer run_index;
    begin
      start = LANES[7:0] * {6'd0, index};
      sub_need = 8'd0;
      for (run_index = 0; run_index < RUNS; run_index = run_index + 1) begin
        lanes_used = run_lanes(groups, rows, start, run_index[1:0]);
        sub_need   = sub_need + lanes_used[7:0];
      end
      if (!is_packed) begin
        sub_need = ({1'b0, groups} <= start) ? 8'd0 :
                   ({1'b0, groups} - start > LANES[7:0]) ? LANES[7:0] : {1'b0, groups} - start;
      end
    end
  endfunction

  // TILE SHAPES
  reg [6:0] shape_groups[0:1];
  reg shape_packed[0:1];
  reg [8:0] shape_rows[0:1];
  reg shape_wr;
  reg shape_rd;
  reg in_tile;  // rows_left holds the head tile
  reg [8:0] rows_left;

  wire head_valid = (tile_count != 2'd0);
  wire [6:0] head_groups = shape_groups[shape_rd];
  wire head_packed = shape_packed[shape_rd];
  wire [8:0] rows_now = in_tile ? rows_left : shape_rows[shape_rd];
  wire [1:0] lr_rows = row_count(head_packed, rows_now);
  wire tile_done = (rows_now == {7'd0, lr_rows});
  wire [1:0] sub_index = (SUBS == 1) ? 2'd0 : sub_row;
  wire row_last = (sub_index == LAST_SUB);

  // SUB-ROW LAYOUT
  // Each lane third of the sub-row takes the next groups of the queue, so
  // third r reads the queue shifted by the empty lanes of the thirds before it.
  wire [7:0] window = LANES[7:0] * {6'd0, sub_index};
  reg [7:0] skip[0:RUNS-1];
  integer r;
  reg [15:0] run_fill;
  reg [7:0] empty;

  always @(*) begin
    empty = 8'd0;
    for (r = 0; r < RUNS; r = r + 1) begin
      skip[r]  = empty;
      run_fill = run_lanes(head_groups, lr_rows, window, r[1:0]);
      empty    = empty + run_fill[15:8] - run_fill[7:0];
    end
  end

  // The head's need is a register set one cycle ahead for the state the head
  // moves to, so the room test and the decoder's issue start from flops.
  reg [7:0] need;  // groups the head sub-row takes
  reg [7:0] shape_need[0:1];  // first sub-row of each held shape

  wire [8:0] rows_next = rows_now - {7'd0, lr_rows};
  wire [1:0] index_next = (SUBS == 1) ? 2'd0 : sub_index + 2'd1;
  wire [7:0] need_in = sub_need(in_group_count, in_packed, row_count(in_packed, in_rows), 2'd0);
  wire [7:0] need_row = sub_need(head_groups, head_packed, row_count(head_packed, rows_next), 2'd0);
  wire [7:0] need_sub = sub_need(head_groups, head_packed, lr_rows, index_next);

  // QUEUE
  // A first sub-row goes to the output or, while a lane row is offered, to the
  // skid, so the queue moves on register state alone and lr_ready drives only
  // the output loads. Later sub-rows wait until no lane row is offered.
  reg [CAP*GW-1:0] queue;
  wire can_fire = head_valid && ({1'b0, need} <= queue_count);
  wire out_free = (sub_index == 2'd0) ? !skid_valid : !lr_valid;
  wire fire = can_fire && out_free;
  wire [CNT_W-1:0] pop = fire ? {1'b0, need} : {CNT_W{1'b0}};
  wire [CNT_W-1:0] kept = queue_count - pop;
  wire [CNT_W-1:0] kept_filled = kept + in_count;  // the push selects it after the add

  // The room test uses the pop of this cycle, so a beat that refills what a
  // lane row takes is accepted in the same cycle. The free counts come from
  // registers, and in_count meets only the compares.
  wire [CNT_W-1:0] free_now = CAP[CNT_W-1:0] - queue_count;
  wire [CNT_W-1:0] free_after = free_now + {1'b0, need};
  wire room_now = (in_count <= free_now);
  wire room_after = can_fire && (in_count <= free_after);
  wire shape_room = !in_first || (tile_count != 2'd2);

  assign in_ready = shape_room && (room_now || (room_after && out_free));

  // The shifts take only the bits a pop or a fill can reach.
  wire [POP_W-1:0] pop_short = pop[POP_W-1:0];
  wire [KEPT_W-1:0] kept_short = kept[KEPT_W-1:0];
  wire [CAP*GW-1:0] popped = queue >> (GW * pop_short);
  wire [CAP*GW-1:0] placed = {{(CAP - LANES) * GW{1'b0}}, in_groups} << (GW * kept_short);
  wire [CAP-1:0] keep_mask = ~({CAP{1'b1}} << kept_short);
  reg [CAP*GW-1:0] queue_next;
  integer g;

  always @(*) begin
    for (g = 0; g < CAP; g = g + 1) begin
      queue_next[GW*g+:GW] = keep_mask[g] ? popped[GW*g+:GW] : placed[GW*g+:GW];
    end
  end

  always @(posedge clk) begin
    queue <= queue_next;
  end

  // CONTROL
  wire shape_pop = fire && row_last && tile_done;
  wire shape_push = in_push && in_first;
  wire first_fire = fire && (sub_index == 2'd0);
  wire to_skid = first_fire && lr_valid && !lr_ready;
  wire from_skid = skid_valid && lr_ready;
  reg  skid_tile_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= {CNT_W{1'b0}};
      tile_count  <= 2'd0;
      shape_wr    <= 1'b0;
      shape_rd    <= 1'b0;
      in_tile     <= 1'b0;
      rows_left   <= 9'd0;
      sub_row     <= 2'd0;
      lr_valid    <= 1'b0;
      lr_tile_end <= 1'b0;
      skid_valid  <= 1'b0;
    end else if (clear) begin
      queue_count <= {CNT_W{1'b0}};
      tile_count  <= 2'd0;
      shape_wr    <= 1'b0;
      shape_rd    <= 1'b0;
      in_tile     <= 1'b0;
      rows_left   <= 9'd0;
      sub_row     <= 2'd0;
      lr_valid    <= 1'b0;
      lr_tile_end <= 1'b0;
      skid_valid  <= 1'b0;
    end else begin
      queue_count <= in_push ? kept_filled : kept;
      tile_count  <= tile_count + {1'b0, shape_push} - {1'b0, shape_pop};
      if (shape_push) begin
        shape_wr <= !shape_wr;
      end
      if (shape_pop) begin
        shape_rd <= !shape_rd;
      end
      if (fire) begin
        sub_row <= row_last ? 2'd0 : sub_index + 2'd1;
      end
      if (fire && row_last) begin
        in_tile   <= !tile_done;
        rows_left <= rows_now - {7'd0, lr_rows};
      end
      if (fire && row_last && !to_skid) begin
        lr_tile_end <= tile_done;
      end else if (from_skid) begin
        lr_tile_end <= skid_tile_end;
      end

      // With sub-rows the skid holds part of a lane row, which is not offered.
      if (fire && row_last) begin
        lr_valid <= 1'b1;
      end else if (lr_ready) begin
        lr_valid <= (SUBS == 1) && skid_valid;
      end
      if (to_skid) begin
        skid_valid <= 1'b1;
      end else if (lr_ready) begin
        skid_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (to_skid) begin
      skid_tile_end <= tile_done;
    end
  end

  // NEED
  // While the next head is still to be pushed, the need of the shape at the
  // input is taken on every cycle, so the select does not wait for the push.
  wire next_from_input = (tile_count == 2'd0) || ((tile_count == 2'd1) && shape_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need <= 8'd0;
    end else if (clear) begin
      need <= 8'd0;
    end else if (next_from_input) begin
      need <= need_in;
    end else if (shape_pop) begin
      need <= shape_need[!shape_rd];
    end else if (fire && row_last) begin
      need <= need_row;
    end else if (fire) begin
      need <= need_sub;
    end
  end

  always @(posedge clk) begin
    if (shape_push) begin
      shape_need[shape_wr]   <= need_in;
      shape_groups[shape_wr] <= in_group_count;
      shape_packed[shape_wr] <= in_packed;
      shape_rows[shape_wr]   <= in_rows;
    end
  end

  // LANE PLACEMENT
  wire [SUB_LANES-1:0] head = queue[SUB_LANES-1:0];
  wire [RUNS*SUB_LANES-1:0] shifted;
  reg [SUB_LANES-1:0] lanes;
  integer lane;
  reg [7:0] place;
  reg [7:0] run;

  genvar k;
  generate
    for (k = 0; k < RUNS; k = k + 1) begin : g_run
      wire [POP_W-1:0] skip_short = skip[k][POP_W-1:0];

      assign shifted[SUB_LANES*k+:SUB_LANES] = head << (GW * skip_short);
    end
  endgenerate

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      place = window + lane[7:0];
      run   = {5'd0, place[7:5]} - {5'd0, window[7:5]};
      if (!head_packed) begin
        lanes[GW*lane+:GW] = (place < {1'b0, head_groups}) ? head[GW*lane+:GW] : {GW{1'b0}};
      end else if (({3'd0, place[4:0]} < {1'b0, head_groups}) && (place[7:5] < {1'b0, lr_rows})) begin
        lanes[GW*lane+:GW] = shifted[SUB_LANES*run+GW*lane+:GW];
      end else begin
        lanes[GW*lane+:GW] = {GW{1'b0}};
      end
    end
  end

  // SKID
  // The free skid loads the placed lanes on every cycle, so its clock enable
  // comes from registers only.
  wire [SUB_LANES-1:0] skid;

  prs_gated_reg #(
      .WIDTH(SUB_LANES)
  ) u_skid (
      .clk (clk),
      .load(!skid_valid),
      .d   (lanes),
      .q   (skid)
  );

  // LANE ROW
  // Sub-rows after the first are written only while the row is not offered,
  // so their enables do not depend on lr_ready and can gate the clock.
  genvar s;
  generate
    for (s = 0; s < SUBS; s = s + 1) begin : g_sub
      wire [SUB_LANES-1:0] part;

      if (s == 0) begin : g_first
        reg [SUB_LANES-1:0] first_part;

        always @(posedge clk) begin
          if (from_skid || (first_fire && !to_skid)) begin
            first_part <= skid_valid ? skid : lanes;
          end
        end

        assign part = first_part;
      end else begin : g_rest
        prs_gated_reg #(
            .WIDTH(SUB_LANES)
        ) u_part (
            .clk (clk),
            .load(fire && (sub_index == s[1:0])),
            .d   (lanes),
            .q   (part)
        );
      end

      assign lr_data[SUB_LANES*s+:SUB_LANES] = part;
    end
  endgenerate

endmodule
