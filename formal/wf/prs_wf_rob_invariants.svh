  // INVARIANTS
  // These make the properties inductive. They are written for two IDs, four
  // slots and two-beat bursts, where an entry {slot, beat} has its beat as
  // its bank and its slot as its bank address, and a slot is {lap, ID}.
  wire [3:0] busy = `WF_ROB.prs_wf_slot_busy;
  wire [3:0] pend = `WF_ROB.prs_wf_slot_pend;
  wire [1:0] id_lap = `WF_ROB.u_view.id_lap;
  wire [1:0] id_beat = `WF_ROB.u_view.id_beat;
  wire [3:0] slot_len = `WF_ROB.u_view.slot_len;
  wire [1:0] drain_slot = `WF_ROB.prs_wf_drain_slot;
  wire drain_beat = `WF_ROB.prs_wf_drain_beat;
  wire [1:0] issue_slot = `WF_ISSUE.prs_wf_issue_slot;
  wire [1:0] ar_slot = issue_slot - 2'd1;
  wire v1 = `WF_ROB.prs_wf_r_valid_s1;
  wire id1 = `WF_ROB.prs_wf_r_id_s1;
  wire [1:0] slot1 = `WF_ROB.prs_wf_r_slot_s1;
  wire beat1 = `WF_ROB.prs_wf_r_beat_s1;
  wire end1 = `WF_ROB.prs_wf_r_end_s1;
  wire [2:0] entry1 = {slot1, beat1};
  wire v2 = `WF_ROB.prs_wf_w_valid_s2;
  wire [2:0] entry2 = `WF_ROB.prs_wf_w_entry_s2;
  wire [7:0] beat_err = `WF_ROB.prs_wf_beat_err;
  wire [1:0] q_head = u_env.q_head;
  wire [3:0] q_count = u_env.q_count;
  wire [1:0] r_beat = u_env.r_beat;
  wire [3:0] q_len = u_env.q_len;
  wire [1:0] first_state = u_env.first_state;
  wire [1:0] second_state = u_env.second_state;
  wire [2:0] first_entry = {u_env.first_label, u_env.first_beat};
  wire [2:0] second_entry = {u_env.second_label, u_env.second_beat};
  wire first_open = (first_state == 2'd1) || (first_state == 2'd2);
  wire second_open = (second_state == 2'd1) || (second_state == 2'd2);
  wire [2:0] busy_count = {2'd0, busy[0]} + {2'd0, busy[1]} + {2'd0, busy[2]} + {2'd0, busy[3]};
  wire [2:0] pend_count = {2'd0, pend[0]} + {2'd0, pend[1]} + {2'd0, pend[2]} + {2'd0, pend[3]};
  wire rd_valid = `WF_ROB.prs_wf_rd_valid_s2;
  wire rd_bank = `WF_ROB.prs_wf_rd_bank_s2;
  wire drain_go = `WF_ROB.prs_wf_drain_go;
  wire [2:0] drain_entry = `WF_ROB.prs_wf_drain_entry;
  reg [2:0] rd_entry;  // entry read by the last drain

  always @(posedge clk) begin
    if (drain_go) begin
      rd_entry <= drain_entry;
    end
  end

  // A tagged beat is in the reorder buffer from its acceptance to its drain
  // read. Its entry can hold a later burst's beat after that.
  reg first_drained;
  reg second_drained;
  reg rd_first;
  reg rd_second;
  wire first_in_rob = (first_state == 2'd2) && !first_drained;
  wire second_in_rob = (second_state == 2'd2) && !second_drained;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_drained <= 1'b0;
      second_drained <= 1'b0;
      rd_first <= 1'b0;
      rd_second <= 1'b0;
    end else if (flush) begin
      first_drained <= 1'b0;
      second_drained <= 1'b0;
      rd_first <= 1'b0;
      rd_second <= 1'b0;
    end else begin
      first_drained <= (first_state == 2'd2)
          && (first_drained || (drain_go && (drain_entry == first_entry)));
      second_drained <= (second_state == 2'd2)
          && (second_drained || (drain_go && (drain_entry == second_entry)));
      rd_first <= drain_go && (drain_entry == first_entry) && first_in_rob;
      rd_second <= drain_go && (drain_entry == second_entry) && second_in_rob;
    end
  end

  // Symbol of an entry, and the error bit owed to a tagged one.
  function automatic [1:0] symbol(input [2:0] entry);
    symbol = {second_in_rob && (entry == second_entry), first_in_rob && (entry == first_entry)};
  endfunction

  function automatic err_ok(input [2:0] entry, input err);
    err_ok = !(first_in_rob && (entry == first_entry) && (err != u_env.first_err))
        && !(second_in_rob && (entry == second_entry) && (err != u_env.second_err));
  endfunction

  // Drain order from the drain pointer.
  function automatic [2:0] order(input [2:0] entry);
    order = {entry[2:1] - drain_slot, entry[0]};
  endfunction

  // ENTRY STATE
  wire [7:0] arrived;
  wire [7:0] live;
  wire [7:0] in_skid;
  wire [7:0] in_ram;

  genvar e;
  genvar b;
  genvar k;
  generate
    for (e = 0; e < 8; e = e + 1) begin : g_entry
      localparam [1:0] SLOT = e[2:1];
      localparam BEAT = e[0];
      localparam ID = e[1];
      localparam LAP = e[2];

      assign arrived[e] = busy[SLOT] && (!pend[SLOT]
          || ((LAP == id_lap[ID]) && (BEAT < id_beat[ID]))) && (BEAT <= slot_len[SLOT]);
      assign live[e] = arrived[e] && !((SLOT == drain_slot) && (BEAT < drain_beat));
      assign in_ram[e] = live[e] && !(v2 && (entry2 == e)) && !in_skid[e];

      i_s2_live :
      assert property (@(posedge clk) !(rst_n && v2 && (entry2 == e)) || live[e]);

      i_skid_live :
      assert property (@(posedge clk) !(rst_n && in_skid[e]) || (live[e] && !(v2 && (entry2 == e))));

      i_ram_data :
      assert property (@(posedge clk)
          !(rst_n && in_ram[e]) || (`WF_ROB.g_bank[BEAT].u_ram.u_view.words[SLOT*2+:2] == symbol(e)));

      i_err_held :
      assert property (@(posedge clk)
          !(rst_n && live[e] && !(v2 && (entry2 == e))) || err_ok(e, beat_err[e]));
    end

    for (b = 0; b < 2; b = b + 1) begin : g_skid
      wire [1:0] held = `WF_ROB.g_bank[b].skid_held;
      wire [1:0] read_sel = `WF_ROB.g_bank[b].skid_read_sel;
      wire [1:0] write_sel = `WF_ROB.g_bank[b].skid_write_sel;
      wire [7:0] entries = `WF_ROB.g_bank[b].skid_entries;
      wire [1:0] read_next = {read_sel[0], read_sel[1]};

      i_skid_pointers :
      assert property (@(posedge clk)
          !rst_n || (((read_sel == 2'b01) || (read_sel == 2'b10))
          && (write_sel == ((held == read_sel) ? read_next : read_sel))
          && ((held == 2'b00) || (held == read_sel) || (held == 2'b11))));

      for (k = 0; k < 2; k = k + 1) begin : g_held
        wire [1:0] addr = entries[k*4+2+:2];
        wire [1:0] data = entries[k*4+:2];

        i_skid_data :
        assert property (@(posedge clk)
            !(rst_n && held[k]) || (live[{addr, b[0]}] && (data == symbol({addr, b[0]}))));
      end

      i_skid_unique :
      assert property (@(posedge clk)
          !(rst_n && (held == 2'b11) && (entries[2+:2] == entries[6+:2])));

      for (e = 0; e < 4; e = e + 1) begin : g_match
        assign in_skid[e*2+b] = (held[0] && (entries[2+:2] == e))
            || (held[1] && (entries[6+:2] == e));
      end
    end

    for (e = 0; e < 2; e = e + 1) begin : g_id
      wire lap = id_lap[e];
      wire beat = id_beat[e];
      wire head = q_head[e];
      wire [1:0] count = q_count[e*2+:2];
      wire place = r_beat[e];
      wire here1 = v1 && (id1 == e);
      wire [1:0] id_pend = {1'b0, pend[e]} + {1'b0, pend[2+e]};
      wire ar_here = `WF_ISSUE.prs_wf_ar_valid && (`WF_ISSUE.prs_wf_ar_id == e);

      i_port_place :
      assert property (@(posedge clk)
          !rst_n || ({head, place} == (here1 ? (end1 ? {~lap, 1'b0} : {lap, beat + 1'b1}) : {lap, beat})));

      i_pend_count :
      assert property (@(posedge clk)
          !rst_n || ((count <= 2'd2) && (id_pend == count + {1'b0, ar_here} + {1'b0, here1 && end1})));

      i_pend_window :
      assert property (@(posedge clk)
          !rst_n || ((!pend[{~lap, e[0]}] || pend[{lap, e[0]}])
          && (pend[{lap, e[0]}] || (beat == 1'b0))
          && (!pend[{lap, e[0]}] || (beat <= slot_len[{lap, e[0]}]))));

      // The next burst of this ID goes to the lap after its pending ones.
      wire [1:0] next_slot = (issue_slot[0] == e[0]) ? issue_slot : issue_slot + 2'd1;

      i_idle_port :
      assert property (@(posedge clk) !(rst_n && (count == 2'd0)) || (place == 1'b0));

      i_next_lap :
      assert property (@(posedge clk) !rst_n || (next_slot[1] == lap + id_pend[0]));

      i_open_lengths :
      assert property (@(posedge clk)
          !rst_n || (((count == 2'd0) || (q_len[{head, e[0]}] == slot_len[{head, e[0]}]))
          && ((count != 2'd2) || (q_len[{~head, e[0]}] == slot_len[{~head, e[0]}]))));
    end
  endgenerate

  i_stage1 :
  assert property (@(posedge clk)
      !(rst_n && v1) || (busy[slot1] && pend[slot1] && (beat1 <= slot_len[slot1])
      && (`WF_ROB.prs_wf_r_data_s1 == symbol(entry1)) && err_ok(entry1, `WF_ROB.prs_wf_r_err_s1)));

  i_stage2 :
  assert property (@(posedge clk)
      !(rst_n && v2) || ((`WF_ROB.prs_wf_w_data_s2 == symbol(entry2)) && err_ok(entry2, `WF_ROB.prs_wf_w_err_s2)));

  i_read_stage :
  assert property (@(posedge clk)
      !(rst_n && rd_valid) || ((rd_bank == rd_entry[0]) && ((rd_bank
      ? `WF_ROB.g_bank[1].u_ram.u_view.read_word : `WF_ROB.g_bank[0].u_ram.u_view.read_word)
      == {rd_second, rd_first}) && !`WF_ROB.prs_wf_rd_resp_s2[0]
      && (!rd_first || (`WF_ROB.prs_wf_rd_resp_s2[1] == u_env.first_err))
      && (!rd_second || (`WF_ROB.prs_wf_rd_resp_s2[1] == u_env.second_err))));

  i_slots :
  assert property (@(posedge clk)
      !rst_n || (((pend & ~busy) == 4'd0) && (`WF_ROB.prs_wf_flight == pend_count[1:0])
      && (pend_count <= 3'd2) && (`WF_ROB.prs_wf_flight_full == (pend_count == 3'd2))
      && (busy[0] == ((2'd0 - drain_slot) < busy_count[1:0] || busy_count[2]))
      && (busy[1] == ((2'd1 - drain_slot) < busy_count[1:0] || busy_count[2]))
      && (busy[2] == ((2'd2 - drain_slot) < busy_count[1:0] || busy_count[2]))
      && (busy[3] == ((2'd3 - drain_slot) < busy_count[1:0] || busy_count[2]))
      && ((issue_slot - drain_slot) == busy_count[1:0])));

  i_drain_idle :
  assert property (@(posedge clk) !(rst_n && !busy[drain_slot]) || (drain_beat == 1'b0));

  i_drain :
  assert property (@(posedge clk)
      !(rst_n && busy[drain_slot]) || ((drain_beat <= slot_len[drain_slot])
      && (!pend[drain_slot] || ((drain_slot[1] == id_lap[drain_slot[0]])
      && (drain_beat <= id_beat[drain_slot[0]])))));

  i_address :
  assert property (@(posedge clk)
      !(rst_n && `WF_ISSUE.prs_wf_ar_valid) || (busy[ar_slot] && pend[ar_slot]
      && (`WF_ISSUE.prs_wf_ar_id == ar_slot[0]) && (`WF_ISSUE.prs_wf_ar_len == slot_len[ar_slot])
      && (ar_slot[1] == q_head[ar_slot[0]] + q_count[ar_slot[0]*2])));

  i_first_requested :
  assert property (@(posedge clk)
      !(rst_n && (first_state == 2'd1)) || (busy[first_entry[2:1]] && pend[first_entry[2:1]]
      && !arrived[first_entry] && !(v1 && (entry1 == first_entry))
      && (first_entry[0] <= slot_len[first_entry[2:1]])
      && ((first_entry[2] == q_head[first_entry[1]]) ? ((q_count[first_entry[1]*2+:2] != 2'd0)
      && (first_entry[0] >= r_beat[first_entry[1]])) : (q_count[first_entry[1]*2+:2] == 2'd2))));

  i_second_requested :
  assert property (@(posedge clk)
      !(rst_n && (second_state == 2'd1)) || (busy[second_entry[2:1]] && pend[second_entry[2:1]]
      && !arrived[second_entry] && !(v1 && (entry1 == second_entry))
      && (second_entry[0] <= slot_len[second_entry[2:1]])
      && ((second_entry[2] == q_head[second_entry[1]]) ? ((q_count[second_entry[1]*2+:2] != 2'd0)
      && (second_entry[0] >= r_beat[second_entry[1]])) : (q_count[second_entry[1]*2+:2] == 2'd2))));

  i_first_accepted :
  assert property (@(posedge clk)
      !(rst_n && first_in_rob) || live[first_entry] || (v1 && (entry1 == first_entry)));

  i_second_accepted :
  assert property (@(posedge clk)
      !(rst_n && second_in_rob) || live[second_entry] || (v1 && (entry1 == second_entry)));

  i_first_drained :
  assert property (@(posedge clk)
      !(rst_n && (first_state == 2'd2) && first_drained)
      || ((rd_valid && rd_first) != first_queued));

  i_second_drained :
  assert property (@(posedge clk)
      !(rst_n && (second_state == 2'd2) && second_drained)
      || ((rd_valid && rd_second) != second_queued));

  i_read_flags :
  assert property (@(posedge clk)
      !rst_n || ((!rd_first || (rd_valid && (first_state == 2'd2) && first_drained))
      && (!rd_second || (rd_valid && (second_state == 2'd2) && second_drained))));

  wire first_ahead = (first_state == 2'd1) || first_in_rob;
  wire second_ahead = (second_state == 2'd1) || second_in_rob;

  i_tag_order :
  assert property (@(posedge clk)
      !rst_n || (((second_state == 2'd0) || (first_state != 2'd0))
      && (!(first_ahead && second_ahead) || (order(first_entry) < order(second_entry)))
      && (!first_ahead || (second_state == 2'd1) || (second_state == 2'd0) || second_in_rob)));
