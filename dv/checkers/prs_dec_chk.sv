// Bound assertions of the weight decoder.
module prs_dec_chk #(
    parameter integer BUILD_R = 0,
    parameter integer ADDR_W  = 40,
    parameter integer LANES   = 96
) (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_tc_dec_valid,
    prs_dec_tc_ready,
    prs_seq_tc_dec,
    prs_wf_valid,
    prs_dec_wf_ready,
    prs_dec_lr_valid,
    prs_lut_lr_ready,
    prs_dec_lr_data,
    prs_dec_sc_valid,
    prs_dq_sc_ready,
    prs_dec_sc_data,
    prs_dec_of_valid,
    prs_cor_of_ready,
    prs_dec_of_data,
    prs_dec_rs_valid,
    prs_cor_rs_ready,
    prs_dec_rs_data,
    prs_dec_st_valid,
    prs_dec_st_slot,
    prs_dec_st_code,
    prs_dec_st_loc,
    prs_seq_flush,
    lr_tile_end,
    gb_skid,
    gb_count,
    gb_tiles,
    gb_sub_row,
    sc_count,
    of_count,
    rs_count,
    stopped,
    draining,
    short_pend,
    beat_take,
    cur_valid,
    cur_slot,
    cur_job_head,
    sub_index,
    head_valid,
    head_pop,
    head_data,
    head_last,
    head_slot,
    in_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */  // weight address and length only
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire prs_seq_tc_dec_valid;
  input wire prs_dec_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_dec;
  input wire prs_wf_valid;
  input wire prs_dec_wf_ready;
  input wire prs_dec_lr_valid;
  input wire prs_lut_lr_ready;
  input wire [PRS_LROW_W-1:0] prs_dec_lr_data;
  input wire prs_dec_sc_valid;
  input wire prs_dq_sc_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_sc_data;
  input wire prs_dec_of_valid;
  input wire prs_cor_of_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_of_data;
  input wire prs_dec_rs_valid;
  input wire prs_cor_rs_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_rs_data;
  input wire prs_dec_st_valid;
  input wire prs_dec_st_slot;
  input wire [7:0] prs_dec_st_code;
  input wire [ADDR_W-1:0] prs_dec_st_loc;
  input wire prs_seq_flush;
  input wire lr_tile_end;
  input wire gb_skid;
  input wire [8:0] gb_count;
  input wire [1:0] gb_tiles;
  input wire [1:0] gb_sub_row;
  input wire [1:0] sc_count;
  input wire [1:0] of_count;
  input wire [1:0] rs_count;
  input wire stopped;
  input wire draining;
  input wire short_pend;
  input wire beat_take;
  input wire cur_valid;
  input wire cur_slot;
  input wire cur_job_head;
  input wire [1:0] sub_index;
  input wire head_valid;
  input wire head_pop;
  input wire [PRS_BEAT_W-1:0] head_data;
  input wire head_last;
  input wire head_slot;
  input wire [1:0] in_count;

  localparam integer RING = 32;
  localparam integer META_DEPTH = (LANES == PRS_SLICE_GROUPS) ? 2 : 1;

  wire tc_fire = prs_seq_tc_dec_valid && prs_dec_tc_ready;
  wire lr_fire = prs_dec_lr_valid && prs_lut_lr_ready;
  wire sc_fire = prs_dec_sc_valid && prs_dq_sc_ready;
  wire of_fire = prs_dec_of_valid && prs_cor_of_ready;
  wire rs_fire = prs_dec_rs_valid && prs_cor_rs_ready;

  // TILE BOOKKEEPING
  reg [8:0] lrows_ring[0:RING-1];
  reg [8:0] rows_ring[0:RING-1];
  reg [6:0] groups_ring[0:RING-1];
  reg packed_ring[0:RING-1];
  reg slot_ring[0:RING-1];
  reg [4:0] status_rd;
  reg [4:0] ring_wr;
  reg [4:0] ring_rd;
  reg [8:0] lr_seen;
  reg [15:0] tiles_open;  // accepted tiles without status
  reg halted;
  reg [31:0] sc_declared;
  reg [31:0] sc_sent;
  reg [31:0] of_declared;
  reg [31:0] of_sent;
  reg [31:0] rs_declared;
  reg [31:0] rs_sent;
  reg stream_at_head;  // the next beat on the stream opens a job

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr        <= 5'd0;
      ring_rd        <= 5'd0;
      status_rd      <= 5'd0;
      lr_seen        <= 9'd0;
      tiles_open     <= 16'd0;
      halted         <= 1'b0;
      sc_declared    <= 32'd0;
      sc_sent        <= 32'd0;
      of_declared    <= 32'd0;
      of_sent        <= 32'd0;
      rs_declared    <= 32'd0;
      rs_sent        <= 32'd0;
      stream_at_head <= 1'b1;
    end else if (prs_seq_flush) begin
      ring_wr        <= 5'd0;
      ring_rd        <= 5'd0;
      status_rd      <= 5'd0;
      lr_seen        <= 9'd0;
      tiles_open     <= 16'd0;
      halted         <= 1'b0;
      sc_declared    <= 32'd0;
      sc_sent        <= 32'd0;
      of_declared    <= 32'd0;
      of_sent        <= 32'd0;
      rs_declared    <= 32'd0;
      rs_sent        <= 32'd0;
      stream_at_head <= 1'b1;
    end else begin
      if (tc_fire) begin
        lrows_ring[ring_wr]  <= prs_seq_tc_dec[PRS_TC_LROWS+:9];
        rows_ring[ring_wr]   <= prs_seq_tc_dec[PRS_TC_ROWS+:9];
        groups_ring[ring_wr] <= prs_seq_tc_dec[PRS_TC_GROUPS+:7];
        packed_ring[ring_wr] <= prs_seq_tc_dec[PRS_TC_PACKED];
        slot_ring[ring_wr]   <= prs_seq_tc_dec[PRS_TC_SLOT];
        ring_wr              <= ring_wr + 5'd1;
        sc_declared          <= sc_declared + {27'd0, prs_seq_tc_dec[PRS_TC_MS_BEATS+:5]};
        of_declared          <= of_declared + {28'd0, prs_seq_tc_dec[PRS_TC_MO_BEATS+:4]};
        rs_declared          <= rs_declared + {26'd0, prs_seq_tc_dec[PRS_TC_MR_BEATS+:6]};
      end
      if (lr_fire) begin
        if (lr_tile_end) begin
          lr_seen <= 9'd0;
          ring_rd <= ring_rd + 5'd1;
        end else begin
          lr_seen <= lr_seen + 9'd1;
        end
      end
      if (prs_dec_st_valid) begin
        status_rd <= status_rd + 5'd1;
      end
      tiles_open <= tiles_open + {15'd0, tc_fire} - {15'd0, prs_dec_st_valid};
      if (prs_dec_st_valid && (prs_dec_st_code != PRS_ERR_NONE)) begin
        halted <= 1'b1;
      end
      sc_sent <= sc_sent + {31'd0, sc_fire};
      of_sent <= of_sent + {31'd0, of_fire};
      rs_sent <= rs_sent + {31'd0, rs_fire};
      if (head_pop) begin
        stream_at_head <= head_last;
      end
    end
  end

  // LANES OUTSIDE THE TILE LAYOUT
  wire [8:0] head_lrows = lrows_ring[ring_rd];
  wire [8:0] head_rows = rows_ring[ring_rd];
  wire [6:0] head_groups = groups_ring[ring_rd];
  wire head_packed = packed_ring[ring_rd];
  wire [10:0] rows_done = {lr_seen, 1'b0} + {2'd0, lr_seen};
  wire [10:0] rows_here = {2'd0, head_rows} - rows_done;
  reg [PRS_LROW_W-1:0] lane_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < PRS_SLICE_GROUPS; lane = lane + 1) begin
      if (head_packed) begin
        lane_mask[PRS_GROUP_W*lane+:PRS_GROUP_W] = {PRS_GROUP_W{
          ((lane % 32) < head_groups) && ((lane / 32) < rows_here)
        }};
      end else begin
        lane_mask[PRS_GROUP_W*lane+:PRS_GROUP_W] = {PRS_GROUP_W{lane < head_groups}};
      end
    end
  end

  // RESET
  // The reset check samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !prs_dec_wf_ready && !prs_dec_tc_ready &&
                   !prs_dec_lr_valid && !prs_dec_sc_valid && !prs_dec_of_valid &&
                   !prs_dec_rs_valid && !prs_dec_st_valid);
  /* verilator lint_on SYNCASYNCNET */

  // HANDSHAKES
  lr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_lr_valid && !prs_lut_lr_ready && !prs_seq_flush |=>
                   prs_dec_lr_valid && $stable(
      prs_dec_lr_data
  ));
  sc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_sc_valid && !prs_dq_sc_ready && !prs_seq_flush |=>
                   prs_dec_sc_valid && $stable(
      prs_dec_sc_data
  ));
  of_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_of_valid && !prs_cor_of_ready && !prs_seq_flush |=>
                   prs_dec_of_valid && $stable(
      prs_dec_of_data
  ));
  rs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_rs_valid && !prs_cor_rs_ready && !prs_seq_flush |=>
                   prs_dec_rs_valid && $stable(
      prs_dec_rs_data
  ));
  // A weight beat read in sub-beats stays at the head until its last one.
  sub_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   sub_index != 2'd0 |-> head_valid && $stable(
      head_data
  ));
  beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> head_slot == cur_slot);
  // Job boundaries of the stream and of the tiles meet, even when the next job
  // uses the same slot.
  beat_job_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_take |-> cur_job_head == stream_at_head);

  // STATUS
  status_per_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid |-> tiles_open != 16'd0 && !halted);
  status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid |-> prs_dec_st_code == PRS_ERR_NONE ||
                   (prs_dec_st_code >= PRS_ERR_W_READ && prs_dec_st_code <= PRS_ERR_W_SCALE) ||
                   (BUILD_R != 0 && (prs_dec_st_code == PRS_ERR_W_RES_INDEX ||
                                     prs_dec_st_code == PRS_ERR_W_RES_NAN)));
  status_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid |-> prs_dec_st_slot == slot_ring[status_rd]);
  status_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid && prs_dec_st_code == PRS_ERR_NONE |->
                   prs_dec_st_loc == {ADDR_W{1'b0}});
  stop_means_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stopped && !draining |-> !prs_dec_wf_ready && !prs_dec_tc_ready);
  drain_ends_at_last :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   draining && head_valid && head_last |=> !draining);

  // LANE ROWS PER TILE
  lr_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n) lr_fire |-> ring_rd != ring_wr);
  lr_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lr_fire |-> (lr_tile_end ? lr_seen + 9'd1 == head_lrows :
                                lr_seen + 9'd1 < head_lrows));
  lr_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_lr_valid |-> (prs_dec_lr_data & ~lane_mask) == {PRS_LROW_W{1'b0}});

  // METADATA BEATS
  sc_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sc_sent <= sc_declared);
  of_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) of_sent <= of_declared);
  rs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rs_sent <= rs_declared);
  generate
    if (BUILD_R == 0) begin : g_build_d
      build_d_no_cor :
      assert property (@(posedge clk) disable iff (!rst_n) !prs_dec_of_valid && !prs_dec_rs_valid);
    end
  endgenerate

  // TRACKED GROUPS
  // Each tile tracks two stream positions picked by an LFSR, records the
  // groups found there in the accepted beats and checks them in the lane rows.
  reg [31:0] lfsr;
  reg [1:0] pack_ring[0:RING-1];
  reg [8:0] meta_ring[0:RING-1];  // scale, offset and residual beats
  reg [8:0] wt_ring[0:RING-1];
  reg job_last_ring[0:RING-1];
  reg [8:0] sym_row_ring[0:1][0:RING-1];
  reg [6:0] sym_group_ring[0:1][0:RING-1];
  reg [PRS_GROUP_W-1:0] sym_value_ring[0:1][0:RING-1];
  reg sym_got_ring[0:1][0:RING-1];
  reg [4:0] stream_rd;
  reg [8:0] stream_beat;
  reg [1:0] sym_seen;  // symbols of the lane-row tile seen so far

  wire [31:0] lfsr_next = {lfsr[30:0], 1'b0} ^ (lfsr[31] ? 32'h0400_0007 : 32'd0);
  wire [8:0] tc_rows_in = prs_seq_tc_dec[PRS_TC_ROWS+:9];
  wire [6:0] tc_groups_in = prs_seq_tc_dec[PRS_TC_GROUPS+:7];
  wire [8:0] pick_row_a = 9'(lfsr[15:0] % {7'd0, tc_rows_in});
  wire [8:0] pick_row_b = 9'(lfsr_next[15:0] % {7'd0, tc_rows_in});
  wire [6:0] pick_group_a = 7'(lfsr[31:16] % {9'd0, tc_groups_in});
  wire [6:0] pick_group_b = 7'(lfsr_next[31:16] % {9'd0, tc_groups_in});
  wire pick_swap = (pick_row_b < pick_row_a) || ((pick_row_b == pick_row_a) && (pick_group_b < pick_group_a));
  wire [8:0] tc_meta = {4'd0, prs_seq_tc_dec[PRS_TC_MS_BEATS+:5]} +
      ((BUILD_R != 0) ? {5'd0, prs_seq_tc_dec[PRS_TC_MO_BEATS+:4]} +
                        {3'd0, prs_seq_tc_dec[PRS_TC_MR_BEATS+:6]} : 9'd0);

  // Weight beat at the head of the input and the stream positions it holds.
  // The groups are read while the beat waits at the head, because with
  // sub-beats a lane row can leave before the beat is taken.
  wire [1:0] stream_pack = pack_ring[stream_rd];
  wire [8:0] stream_meta = meta_ring[stream_rd];
  wire stream_weight = head_valid && !draining && !stopped && (stream_beat >= stream_meta);
  wire [8:0] weight_index = stream_beat - stream_meta;
  wire [7:0] stream_gpb = (stream_pack == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                          (stream_pack == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
  wire [16:0] stream_base = 17'(weight_index) * 17'(stream_gpb);
  wire stream_tile_end = beat_take && (stream_beat + 9'd1 == stream_meta + wt_ring[stream_rd]);

  // Group j of a beat as engine trits, decoded from the packing rules.
  function automatic [PRS_GROUP_W-1:0] group_of(input [PRS_BEAT_W-1:0] beat, input [1:0] pack,
                                                input integer j);
    integer m;
    integer t;
    integer digit;
    integer nonzero;
    reg [7:0] code;
    reg [4:0] code3;
    reg [1:0] trit;
    begin
      group_of = {PRS_GROUP_W{1'b0}};
      nonzero  = 0;
      code3    = beat[64*(j/12)+5*(j%12)+:5];
      for (m = 0; m < 4; m = m + 1) begin
        trit = PRS_TRIT_ZERO;
        if (pack == PRS_PACK_2BIT) begin
          code = {6'd0, beat[8*j+2*m+:2]};
          trit = (code == 8'd0) ? PRS_TRIT_NEG : (code == 8'd2) ? PRS_TRIT_POS : PRS_TRIT_ZERO;
        end else if (pack == PRS_PACK_5T) begin
          t = 4 * j + m;
          code = beat[8*(t/5)+:8];
          digit = {24'd0, code};
          digit = (digit / (3 ** (t % 5))) % 3;
          trit = (digit == 0) ? PRS_TRIT_NEG : (digit == 2) ? PRS_TRIT_POS : PRS_TRIT_ZERO;
        end else if (code3[1:0] != m[1:0]) begin
          trit = code3[2+nonzero] ? PRS_TRIT_NEG : PRS_TRIT_POS;
          nonzero = nonzero + 1;
        end
        group_of[2*m+:2] = trit;
      end
    end
  endfunction

  reg [1:0] sym_here;
  reg [1:0] sym_match;
  reg [8:0] sym_lrow;
  reg [1:0] sym_third;
  reg [6:0] sym_lane;
  integer taken;
  integer sym;
  wire [16:0] sym_pos[0:1];
  wire [1:0] sym_in_beat;
  genvar held;

  generate
    for (held = 0; held < 2; held = held + 1) begin : g_sym_pos
      assign sym_pos[held] = 17'(sym_row_ring[held][stream_rd]) * 17'(groups_ring[stream_rd]) +
          17'(sym_group_ring[held][stream_rd]);
      assign sym_in_beat[held] = (sym_pos[held] >= stream_base) &&
          (sym_pos[held] < stream_base + 17'(stream_gpb));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr        <= 32'h1357_9BDF;
      stream_rd   <= 5'd0;
      stream_beat <= 9'd0;
      sym_seen    <= 2'd0;
    end else if (prs_seq_flush) begin
      stream_rd   <= 5'd0;
      stream_beat <= 9'd0;
      sym_seen    <= 2'd0;
    end else begin
      if (tc_fire) begin
        lfsr <= {lfsr_next[30:0], 1'b0} ^ (lfsr_next[31] ? 32'h0400_0007 : 32'd0);
        pack_ring[ring_wr] <= prs_seq_tc_dec[PRS_TC_PACK+:2];
        meta_ring[ring_wr] <= tc_meta;
        wt_ring[ring_wr] <= prs_seq_tc_dec[PRS_TC_WT_BEATS+:9];
        job_last_ring[ring_wr] <= prs_seq_tc_dec[PRS_TC_JOB_LAST];
        sym_row_ring[0][ring_wr] <= pick_swap ? pick_row_b : pick_row_a;
        sym_group_ring[0][ring_wr] <= pick_swap ? pick_group_b : pick_group_a;
        sym_row_ring[1][ring_wr] <= pick_swap ? pick_row_a : pick_row_b;
        sym_group_ring[1][ring_wr] <= pick_swap ? pick_group_a : pick_group_b;
        sym_got_ring[0][ring_wr] <= 1'b0;
        sym_got_ring[1][ring_wr] <= 1'b0;
      end
      if (beat_take) begin
        stream_beat <= stream_tile_end ? 9'd0 : stream_beat + 9'd1;
        if (stream_tile_end) begin
          stream_rd <= stream_rd + 5'd1;
        end
      end
      if (stream_weight) begin
        for (taken = 0; taken < 2; taken = taken + 1) begin
          if (sym_in_beat[taken]) begin
            sym_value_ring[taken][stream_rd] <= group_of(
                head_data, stream_pack, 32'(sym_pos[taken] - stream_base)
            );
            sym_got_ring[taken][stream_rd] <= 1'b1;
          end
        end
      end
      if (lr_fire) begin
        sym_seen <= lr_tile_end ? 2'd0 : sym_seen | sym_here;
      end
    end
  end

  // Lane row and lane of each symbol of the lane-row tile.

  always @(*) begin
    for (sym = 0; sym < 2; sym = sym + 1) begin
      if (head_packed) begin
        sym_lrow  = sym_row_ring[sym][ring_rd] / 9'd3;
        sym_third = 2'(sym_row_ring[sym][ring_rd] % 9'd3);
        sym_lane  = {sym_third, 5'd0} + sym_group_ring[sym][ring_rd];
      end else begin
        sym_lrow  = sym_row_ring[sym][ring_rd];
        sym_third = 2'd0;
        sym_lane  = sym_group_ring[sym][ring_rd];
      end
      sym_here[sym] = (lr_seen == sym_lrow);
      sym_match[sym] = sym_got_ring[sym][ring_rd] &&
          (prs_dec_lr_data[PRS_GROUP_W*sym_lane+:PRS_GROUP_W] == sym_value_ring[sym][ring_rd]);
    end
  end

  symbol_first_placed :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   lr_fire && sym_here[0] |-> sym_match[0]);
  symbol_second_placed :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   lr_fire && sym_here[1] |-> sym_match[1]);
  symbol_order :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   lr_fire && sym_here[1] |-> sym_here[0] || sym_seen[0]);
  symbol_beat_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   beat_take |-> stream_rd != ring_wr);

  // SHORT STREAM
  // The layout end is taken from the tile commands, and the location from
  // the job record of the slot reported.
  wire stream_job_end = stream_tile_end && job_last_ring[stream_rd];
  wire stream_cut = beat_take && head_last && !stream_job_end;
  wire [ADDR_W-1:0] stream_end[0:1];
  reg [ADDR_W-1:0] stream_end_before[0:1];  // a cycle late, as the status
  reg cut_at_tile_end;  // last beat taken ended a tile before the layout end
  genvar job;

  generate
    for (job = 0; job < 2; job = job + 1) begin : g_stream_end
      assign stream_end[job] = prs_seq_job_info[PRS_JI_W*job+PRS_JI_W_ADDR+:ADDR_W] +
          ADDR_W'(prs_seq_job_info[PRS_JI_W*job+PRS_JI_W_LEN+:32]);
    end
  endgenerate

  always @(posedge clk) begin
    stream_end_before[0] <= stream_end[0];
    stream_end_before[1] <= stream_end[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_at_tile_end <= 1'b0;
    end else begin
      cut_at_tile_end <= stream_cut && stream_tile_end && !prs_seq_flush;
    end
  end

  short_set_by_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !short_pend && !stream_cut |=> !short_pend);
  short_cut_caught :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stream_cut && !prs_seq_flush |=> short_pend ||
                   (prs_dec_st_valid && prs_dec_st_code != PRS_ERR_NONE));
  short_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   short_pend |-> !head_pop && !prs_dec_wf_ready && !draining);
  short_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   short_pend && cur_valid && !stopped && !prs_seq_flush |=>
                   prs_dec_st_valid && prs_dec_st_code == PRS_ERR_W_SHORT);
  short_status_from_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid && prs_dec_st_code == PRS_ERR_W_SHORT |-> short_pend);
  short_status_loc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_dec_st_valid && prs_dec_st_code == PRS_ERR_W_SHORT |->
                   prs_dec_st_loc == stream_end_before[prs_dec_st_slot]);
  // A tile the stream holds whole is reported clean, or with an error of its
  // own last beat, never as short.
  short_tile_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cut_at_tile_end |-> prs_dec_st_valid && prs_dec_st_code != PRS_ERR_W_SHORT);
  c_short_tile_end :
  cover property (@(posedge clk) disable iff (!rst_n) cut_at_tile_end && short_pend);

  // GEARBOX AND BUFFERS
  gearbox_depth :
  assert property (@(posedge clk) disable iff (!rst_n) gb_count <= 9'(2 * LANES) && gb_tiles <= 2'd2);
  // Sub-rows after the first are written on a gated clock whose enable
  // ignores lr_ready, which holds only while no lane row is offered. A lane
  // row offered past the first sub-row has the next first sub-row in the skid.
  gearbox_sub_row_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gb_sub_row != 2'd0 && prs_dec_lr_valid |-> gb_skid && LANES < PRS_SLICE_GROUPS);
  gearbox_skid_behind_row :
  assert property (@(posedge clk) disable iff (!rst_n) gb_skid |-> prs_dec_lr_valid);
  gearbox_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   gb_skid && !prs_lut_lr_ready |=> gb_skid);
  gearbox_skid_moves :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   gb_skid && prs_lut_lr_ready |=> !gb_skid &&
                   (prs_dec_lr_valid == (LANES == PRS_SLICE_GROUPS)));
  input_depth :
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2);
  input_taken :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   prs_wf_valid && prs_dec_wf_ready |=> in_count != 2'd0);
  meta_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sc_count <= 2'(META_DEPTH) && of_count <= 2'(META_DEPTH) &&
                   rs_count <= 2'(META_DEPTH));

endmodule

bind prs_dec prs_dec_chk #(
    .BUILD_R(BUILD_R),
    .ADDR_W (ADDR_W),
    .LANES  (LANES)
) u_prs_dec_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prs_seq_job_info    (prs_seq_job_info),
    .prs_seq_tc_dec_valid(prs_seq_tc_dec_valid),
    .prs_dec_tc_ready    (prs_dec_tc_ready),
    .prs_seq_tc_dec      (prs_seq_tc_dec),
    .prs_wf_valid        (prs_wf_valid),
    .prs_dec_wf_ready    (prs_dec_wf_ready),
    .prs_dec_lr_valid    (prs_dec_lr_valid),
    .prs_lut_lr_ready    (prs_lut_lr_ready),
    .prs_dec_lr_data     (prs_dec_lr_data),
    .prs_dec_sc_valid    (prs_dec_sc_valid),
    .prs_dq_sc_ready     (prs_dq_sc_ready),
    .prs_dec_sc_data     (prs_dec_sc_data),
    .prs_dec_of_valid    (prs_dec_of_valid),
    .prs_cor_of_ready    (prs_cor_of_ready),
    .prs_dec_of_data     (prs_dec_of_data),
    .prs_dec_rs_valid    (prs_dec_rs_valid),
    .prs_cor_rs_ready    (prs_cor_rs_ready),
    .prs_dec_rs_data     (prs_dec_rs_data),
    .prs_dec_st_valid    (prs_dec_st_valid),
    .prs_dec_st_slot     (prs_dec_st_slot),
    .prs_dec_st_code     (prs_dec_st_code),
    .prs_dec_st_loc      (prs_dec_st_loc),
    .prs_seq_flush       (prs_seq_flush),
    .lr_tile_end         (lr_tile_end),
    .gb_skid             (gb_skid),
    .gb_count            (gb_count),
    .gb_tiles            (gb_tiles),
    .gb_sub_row          (gb_sub_row),
    .sc_count            (sc_count),
    .of_count            (of_count),
    .rs_count            (rs_count),
    .stopped             (stopped),
    .draining            (draining),
    .short_pend          (short_pend),
    .beat_take           (beat_take),
    .cur_valid           (cur_valid),
    .cur_slot            (cur_slot),
    .cur_job_head        (cur_job_head),
    .sub_index           (sub_index),
    .head_valid          (head_valid),
    .head_pop            (head_pop),
    .head_data           (head_data),
    .head_last           (head_last),
    .head_slot           (head_slot),
    .in_count            (in_count)
);
