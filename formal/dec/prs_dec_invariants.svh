      // INVARIANTS
      // These make the push checks inductive. They tie the decoder state to
      // the harness stream: the input buffer holds the beats between the
      // decoder's place in the current tile and the stream's next beat, each
      // as the harness builds it, and the current and next tile registers
      // hold the commands taken.
      localparam integer PTRS = 3;  // stream, then the beats of entries 0 and 1
      localparam integer WORD_W = PRS_BEAT_W + 4;

      // Beats recorded per input buffer entry, as stream places
      reg [TILE_W-1:0] entry_tile[0:1];
      reg entry_scale_done[0:1];
      reg [3:0] entry_index[0:1];
      wire [1:0] write_sel = dut.u_in_buf.write_sel;
      wire [1:0] read_sel = dut.u_in_buf.read_sel;
      wire [2*WORD_W-1:0] entries = dut.u_in_buf.entries;
      integer entry;

      always @(posedge clk) begin
        for (entry = 0; entry < 2; entry = entry + 1) begin
          if (beat_fire && write_sel[entry]) begin
            entry_tile[entry]       <= beat_tile;
            entry_scale_done[entry] <= scale_done;
            entry_index[entry]      <= beat_index;
          end
        end
      end

      // The beat inputs of each entry are recorded as well, so the word
      // check compares one beat builder with another on equal inputs.
      reg rec_weight[0:1];
      reg [1:0] rec_pack[0:1];
      reg rec_has1[0:1];
      reg [6:0] rec_index1[0:1];
      reg rec_has2[0:1];
      reg [6:0] rec_index2[0:1];
      reg rec_slot[0:1];
      reg rec_last[0:1];

      always @(posedge clk) begin
        for (entry = 0; entry < 2; entry = entry + 1) begin
          if (beat_fire && write_sel[entry]) begin
            rec_weight[entry] <= weight_now;
            rec_pack[entry]   <= part_pack;
            rec_has1[entry]   <= in_beat1;
            rec_index1[entry] <= offset1[6:0];
            rec_has2[entry]   <= in_beat2;
            rec_index2[entry] <= offset2[6:0];
            rec_slot[entry]   <= beat_slot;
            rec_last[entry]   <= beat_last;
          end
        end
      end

      wire [2*WORD_W-1:0] rec_word;
      wire [1:0] rec_matches;

      genvar ei;
      for (ei = 0; ei < 2; ei = ei + 1) begin : g_rec
        wire [PRS_BEAT_W-1:0] data;

        prs_dec_formal_beat u_rec_beat (
            .weight(rec_weight[ei]),
            .pack  (rec_pack[ei]),
            .has1  (rec_has1[ei]),
            .index1(rec_index1[ei]),
            .has2  (rec_has2[ei]),
            .index2(rec_index2[ei]),
            .data  (data)
        );

        assign rec_word[WORD_W*ei+:WORD_W] = {rec_slot[ei], rec_last[ei], PRS_RESP_OKAY, data};
      end

      // STREAM PLACES
      // Each place gives its beat word and the place after it.
      wire [PTRS*TILE_W-1:0] place_tile = {entry_tile[1], entry_tile[0], beat_tile};
      wire [PTRS-1:0] place_done = {entry_scale_done[1], entry_scale_done[0], scale_done};
      wire [PTRS*4-1:0] place_index = {entry_index[1], entry_index[0], beat_index};
      wire [PTRS*TILE_W-1:0] after_tile;
      wire [PTRS-1:0] after_done;
      wire [PTRS*4-1:0] after_index;

      genvar pi;
      for (pi = 0; pi < PTRS; pi = pi + 1) begin : g_place
        wire [TILE_W-1:0] tile = place_tile[TILE_W*pi+:TILE_W];
        wire done = place_done[pi];
        wire [3:0] index = place_index[4*pi+:4];
        wire [1:0] pack = tile_pack[tile];
        wire [7:0] gpb = (pack == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                         (pack == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
        wire scale = tile_ms[tile] && !done;
        wire tile_end = !scale && (index + 4'd1 == tile_wt_beats[tile]);
        wire [11:0] base = {8'd0, index} * {4'd0, gpb};
        wire [11:0] at1 = {2'd0, track_pos1} - base;
        wire [11:0] at2 = {2'd0, track_pos2} - base;
        wire has1 = !scale && (tile == track_tile1) && ({2'd0, track_pos1} >= base) && (at1 < {4'd0, gpb});
        wire has2 = !scale && (tile == track_tile2) && ({2'd0, track_pos2} >= base) && (at2 < {4'd0, gpb});

        // An entry's recorded inputs are those of its stream place.
        if (pi > 0) begin : g_match
          assign rec_matches[pi-1] = (rec_weight[pi-1] == !scale) && (rec_pack[pi-1] == pack) &&
              (rec_has1[pi-1] == has1) && (!has1 || (rec_index1[pi-1] == at1[6:0])) &&
              (rec_has2[pi-1] == has2) && (!has2 || (rec_index2[pi-1] == at2[6:0])) &&
              (rec_slot[pi-1] == tile_slot[tile]) && (rec_last[pi-1] == (tile_end && tile_last[tile]));
        end
        assign after_tile[TILE_W*pi+:TILE_W] = tile_end ? tile + 1'b1 : tile;
        assign after_done[pi] = !tile_end && (done || scale);
        assign after_index[4*pi+:4] = tile_end ? 4'd0 : scale ? index : index + 4'd1;
      end

      // The stream place after a recorded beat
      function automatic place_follows(input [TILE_W-1:0] tile, input done, input [3:0] index,
                                       input [TILE_W-1:0] next_tile, input next_done,
                                       input [3:0] next_index);
        begin
          place_follows = (tile == next_tile) && (done == next_done) && (index == next_index);
        end
      endfunction

      // CURRENT TILE
      // The decoder's place: the tile of the gearbox pushes, past its scale
      // beat once that is taken, at the weight beats taken so far.
      wire [TILE_W-1:0] cur_tile = push_tile;
      wire [3:0] cur_wt = tile_wt_beats[cur_tile];
      wire [1:0] cur_pack_want = tile_pack[cur_tile];
      wire [6:0] cur_groups_want = tile_groups[cur_tile];
      wire [2:0] cur_rows_want = tile_rows[cur_tile];
      wire [7:0] cur_gpb = (cur_pack_want == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                           (cur_pack_want == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
      wire [3:0] cur_taken = cur_wt - dut.cur_wt_left[3:0];
      wire cur_done = tile_ms[cur_tile] && (dut.cur_ms_left == 5'd0);
      wire [9:0] cur_base = {6'd0, cur_taken} * {2'd0, cur_gpb};
      wire [9:0] cur_sub_base = {8'd0, dut.sub_index} * {2'd0, sub_groups};

      wire head = read_sel[1];
      wire [1:0] in_count = dut.in_count;
      wire [TILE_W-1:0] head_tile = head ? entry_tile[1] : entry_tile[0];
      wire head_done = head ? entry_scale_done[1] : entry_scale_done[0];
      wire [3:0] head_index = head ? entry_index[1] : entry_index[0];
      wire [TILE_W-1:0] head_after_tile = head ? after_tile[TILE_W*2+:TILE_W] : after_tile[TILE_W+:TILE_W];
      wire head_after_done = head ? after_done[2] : after_done[1];
      wire [3:0] head_after_index = head ? after_index[8+:4] : after_index[4+:4];
      wire [TILE_W-1:0] tail_tile = head ? entry_tile[0] : entry_tile[1];
      wire tail_done = head ? entry_scale_done[0] : entry_scale_done[1];
      wire [3:0] tail_index = head ? entry_index[0] : entry_index[1];
      wire [TILE_W-1:0] tail_after_tile = head ? after_tile[TILE_W+:TILE_W] : after_tile[TILE_W*2+:TILE_W];
      wire tail_after_done = head ? after_done[1] : after_done[2];
      wire [3:0] tail_after_index = head ? after_index[4+:4] : after_index[8+:4];
      wire [WORD_W-1:0] head_word = head ? rec_word[WORD_W+:WORD_W] : rec_word[0+:WORD_W];
      wire [WORD_W-1:0] tail_word = head ? rec_word[0+:WORD_W] : rec_word[WORD_W+:WORD_W];
      wire head_matches = head ? rec_matches[1] : rec_matches[0];
      wire tail_matches = head ? rec_matches[0] : rec_matches[1];
      wire records_hold = ((in_count == 2'd0) || head_matches) && ((in_count != 2'd2) || tail_matches);
      wire [WORD_W-1:0] head_entry = head ? entries[WORD_W+:WORD_W] : entries[0+:WORD_W];
      wire [WORD_W-1:0] tail_entry = head ? entries[0+:WORD_W] : entries[WORD_W+:WORD_W];

      wire buffer_holds = (in_count <= 2'd2) && ((read_sel == 2'b01) || (read_sel == 2'b10)) &&
          ((write_sel == 2'b01) || (write_sel == 2'b10)) && (dut.head_valid == (in_count != 2'd0)) &&
          ((write_sel == read_sel) == (in_count != 2'd1));
      wire words_hold = ((in_count == 2'd0) || (head_entry == head_word)) &&
          ((in_count != 2'd2) || (tail_entry == tail_word));

      wire head_is_cur = place_follows(head_tile, head_done, head_index, cur_tile, cur_done, cur_taken);
      wire stream_is_cur = place_follows(beat_tile, scale_done, beat_index, cur_tile, cur_done, cur_taken);
      wire stream_after_head = place_follows(head_after_tile, head_after_done, head_after_index,
                                             beat_tile, scale_done, beat_index);
      wire tail_after_head = place_follows(head_after_tile, head_after_done, head_after_index,
                                           tail_tile, tail_done, tail_index);
      wire stream_after_tail = place_follows(tail_after_tile, tail_after_done, tail_after_index,
                                             beat_tile, scale_done, beat_index);
      wire entries_taken = ((in_count == 2'd0) || (head_tile < tc_count)) &&
          ((in_count != 2'd2) || (tail_tile < tc_count));
      wire order_holds = !entries_taken ? 1'b0 : !dut.cur_valid ? ((in_count == 2'd0) && (beat_tile == cur_tile) && !scale_done &&
                                           (beat_index == 4'd0) && (push_done == 10'd0)) :
          (in_count == 2'd0) ? stream_is_cur :
          (in_count == 2'd1) ? (head_is_cur && stream_after_head) :
          (head_is_cur && tail_after_head && stream_after_tail);

      // Tiles taken: the current one, then the one held as next.
      wire [TILE_W:0] taken_want = {1'b0, push_tile} + {{TILE_W{1'b0}}, dut.cur_valid} +
                                   {{TILE_W{1'b0}}, dut.nxt_valid};
      wire tiles_holds = ({1'b0, tc_count} == taken_want);

      wire cur_fields_holds = !dut.cur_valid || ((dut.cur_pack == cur_pack_want) &&
          (dut.cur_group_count == cur_groups_want) && (dut.cur_packed == (cur_groups_want <= 7'd32)) &&
          (dut.cur_rows == {6'd0, cur_rows_want}) && (dut.cur_job_last == tile_last[cur_tile]) &&
          (dut.cur_sub_groups == sub_groups) && (dut.cur_mo_left == 4'd0) && (dut.cur_mr_left == 6'd0) &&
          (dut.cur_ms_left <= {4'd0, tile_ms[cur_tile]}) && (dut.cur_wt_left != 9'd0) &&
          (dut.cur_wt_left <= {5'd0, cur_wt}));

      wire cur_progress_holds = !dut.cur_valid ? (dut.sub_index == 2'd0) : ((dut.cur_groups_left == {5'd0, push_left}) &&
          (push_done == cur_base + cur_sub_base) && (push_done < push_total) &&
          ((dut.cur_ms_left == 5'd0) || ((cur_taken == 4'd0) && (dut.sub_index == 2'd0))) &&
          (dut.cur_sub_end == (dut.cur_groups_left <= {7'd0, dut.cur_sub_groups})) &&
          (dut.cur_weight_first == (cur_taken == 4'd0)) && (dut.sub_index <= 2'(SUBS - 1)) &&
          ((dut.sub_index == 2'd0) || (in_count != 2'd0)));

      wire [TILE_W-1:0] nxt_tile = tc_count - 1'b1;
      wire [PRS_TC_W-1:0] nxt_tc = dut.nxt_tc;
      wire nxt_holds = !dut.nxt_valid || ((nxt_tc[PRS_TC_PACK+:2] == tile_pack[nxt_tile]) &&
          (nxt_tc[PRS_TC_GROUPS+:7] == tile_groups[nxt_tile]) &&
          (nxt_tc[PRS_TC_PACKED] == (tile_groups[nxt_tile] <= 7'd32)) &&
          (nxt_tc[PRS_TC_ROWS+:9] == {6'd0, tile_rows[nxt_tile]}) &&
          (nxt_tc[PRS_TC_WT_BEATS+:9] == {5'd0, tile_wt_beats[nxt_tile]}) &&
          (nxt_tc[PRS_TC_MS_BEATS+:5] == {4'd0, tile_ms[nxt_tile]}) &&
          (nxt_tc[PRS_TC_JOB_LAST] == tile_last[nxt_tile]) &&
          (dut.nxt_groups == {8'd0, tile_rows[nxt_tile]} * {8'd0, tile_groups[nxt_tile]}));

      wire clean_holds = !dut.stopped && !dut.draining && !dut.short_pend &&
          (dut.prs_dec_st_code == PRS_ERR_NONE);

      // Every tile taken has a legal shape, and the tags lie inside their tiles.
      reg tiles_legal;
      reg [7:0] legal_gpb;
      reg [11:0] legal_groups;
      reg [9:0] legal_total;
      integer t;

      always @(*) begin
        tiles_legal = 1'b1;
        for (t = 0; t < TILES; t = t + 1) begin
          legal_gpb = (tile_pack[t] == PRS_PACK_2BIT) ? PRS_GPB_2BIT[7:0] :
                      (tile_pack[t] == PRS_PACK_5T) ? PRS_GPB_5T[7:0] : PRS_GPB_3OF4[7:0];
          legal_groups = {8'd0, tile_wt_beats[t]} * {4'd0, legal_gpb};
          legal_total = {7'd0, tile_rows[t]} * {3'd0, tile_groups[t]};
          if (t < tc_count) begin
            if ((tile_pack[t] == 2'd3) || (tile_groups[t] == 7'd0) || (tile_groups[t] > 7'd96) ||
                (tile_rows[t] == 3'd0) || (tile_rows[t] > MAX_ROWS) || (tile_wt_beats[t] == 4'd0) ||
                (legal_groups < {2'd0, legal_total}) ||
                (legal_groups - {4'd0, legal_gpb} >= {2'd0, legal_total}) || tile_mo[t] || tile_mr[t]) begin
              tiles_legal = 1'b0;
            end
            if ((t == track_tile1) && ((track_row1 >= tile_rows[t]) || (track_group1 >= tile_groups[t]))) begin
              tiles_legal = 1'b0;
            end
            if ((t == track_tile2) && ((track_row2 >= tile_rows[t]) || (track_group2 >= tile_groups[t]))) begin
              tiles_legal = 1'b0;
            end
          end
        end
      end

      wire stream_holds = !offset_done && !resid_done && (!scale_done || tile_ms[beat_tile]) &&
          (beat_tile >= push_tile) && (beat_tile <= tc_count) &&
          ((beat_tile < tc_count) ? (beat_index < tile_wt_beats[beat_tile]) :
                                    ((beat_tile == tc_count) && !scale_done && (beat_index == 4'd0)));

      // A beat at the head of a current tile raises no error.
      wire no_error_holds = !(dut.head_valid && dut.cur_valid && dut.error_now);
      wire control_facts = buffer_holds && order_holds && records_hold && tiles_holds && cur_fields_holds &&
          cur_progress_holds && nxt_holds && tiles_legal && stream_holds;
      wire data_facts = words_hold && clean_holds && no_error_holds;

      // STAGES
      // Stage 1 proves the control facts and takes the data facts of the
      // cycle before as given. Stage 2 proves the data facts and takes the
      // control facts of every cycle as given. Stage 3 checks the pushes on
      // every state that meets both. By induction over the cycles every
      // reachable state meets both sets, because stage 1 leans only on
      // earlier cycles of stage 2.
      if (INVARIANTS == 1) begin : g_control_stage
        reg data_before;

        always @(posedge clk) begin
          data_before <= !rst_n || data_facts;
        end

        u_data_before :
        assume property (@(posedge clk) data_before);
        i_buffer :
        assert property (@(posedge clk) !rst_n || buffer_holds);
        i_order :
        assert property (@(posedge clk) !rst_n || order_holds);
        i_records :
        assert property (@(posedge clk) !rst_n || records_hold);
        i_tiles :
        assert property (@(posedge clk) !rst_n || tiles_holds);
        i_cur_fields :
        assert property (@(posedge clk) !rst_n || cur_fields_holds);
        i_cur_progress :
        assert property (@(posedge clk) !rst_n || cur_progress_holds);
        i_nxt :
        assert property (@(posedge clk) !rst_n || nxt_holds);
        i_tiles_legal :
        assert property (@(posedge clk) !rst_n || tiles_legal);
        i_stream :
        assert property (@(posedge clk) !rst_n || stream_holds);
      end

      if (INVARIANTS >= 2) begin : g_control_known
        u_control :
        assume property (@(posedge clk) !rst_n || control_facts);
      end

      if (INVARIANTS == 2) begin : g_data_stage
        i_words :
        assert property (@(posedge clk) !rst_n || words_hold);
        i_clean :
        assert property (@(posedge clk) !rst_n || clean_holds);
        i_no_error :
        assert property (@(posedge clk) !rst_n || no_error_holds);
      end

      if (INVARIANTS == 3) begin : g_data_known
        u_data :
        assume property (@(posedge clk) !rst_n || data_facts);
      end
