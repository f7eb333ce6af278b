  // INVARIANTS
  // These make the properties inductive. An entry {slot, beat} has beat bit 0
  // as its bank and the rest as its bank address, and a slot is {lap, ID}.
  // Each ID owns LAPS slots, which must be a power of two and at least two.
  localparam integer LAPS = SLOTS / IDS;
  localparam integer LAP_W = $clog2(LAPS);
  localparam integer SLOT_W = LAP_W + ID_W;
  localparam integer ENTRIES = SLOTS * BURST_BEATS;
  localparam integer ENTRY_W = SLOT_W + BEAT_W;
  localparam integer BANK_AW = ENTRY_W - 1;
  localparam integer SKID_W = BANK_AW + 2;
  localparam integer COUNT_W = SLOT_W + 1;
  localparam integer QCOUNT_W = LAP_W + 1;

  wire [SLOTS-1:0] busy = `WF_ROB.prs_wf_slot_busy;
  wire [SLOTS-1:0] pend = `WF_ROB.prs_wf_slot_pend;
  wire [IDS*LAP_W-1:0] id_lap = `WF_ROB.u_view.id_lap;
  wire [IDS*BEAT_W-1:0] id_beat = `WF_ROB.u_view.id_beat;
  wire [SLOTS*BEAT_W-1:0] slot_len = `WF_ROB.u_view.slot_len;
  wire [SLOT_W-1:0] drain_slot = `WF_ROB.prs_wf_drain_slot;
  wire [BEAT_W-1:0] drain_beat = `WF_ROB.prs_wf_drain_beat;
  wire [SLOT_W-1:0] issue_slot = `WF_ISSUE.prs_wf_issue_slot;
  wire [SLOT_W-1:0] ar_slot = issue_slot - 1'b1;
  wire v1 = `WF_ROB.prs_wf_r_valid_s1;
  wire [ID_W-1:0] id1 = `WF_ROB.prs_wf_r_id_s1;
  wire [SLOT_W-1:0] slot1 = `WF_ROB.prs_wf_r_slot_s1;
  wire [BEAT_W-1:0] beat1 = `WF_ROB.prs_wf_r_beat_s1;
  wire end1 = `WF_ROB.prs_wf_r_end_s1;
  wire [ENTRY_W-1:0] entry1 = {slot1, beat1};
  wire v2 = `WF_ROB.prs_wf_w_valid_s2;
  wire [ENTRY_W-1:0] entry2 = `WF_ROB.prs_wf_w_entry_s2;
  wire [ENTRIES-1:0] beat_err = `WF_ROB.prs_wf_beat_err;
  wire [IDS*LAP_W-1:0] q_head = u_env.q_head;
  wire [IDS*QCOUNT_W-1:0] q_count = u_env.q_count;
  wire [IDS*BEAT_W-1:0] r_beat = u_env.r_beat;
  wire [SLOTS*BEAT_W-1:0] q_len = u_env.q_len;
  wire [1:0] first_state = u_env.first_state;
  wire [1:0] second_state = u_env.second_state;
  wire [ENTRY_W-1:0] first_entry = {u_env.first_label, u_env.first_beat};
  wire [ENTRY_W-1:0] second_entry = {u_env.second_label, u_env.second_beat};
  wire rd_valid = `WF_ROB.prs_wf_rd_valid_s2;
  wire rd_bank = `WF_ROB.prs_wf_rd_bank_s2;
  wire drain_go = `WF_ROB.prs_wf_drain_go;
  wire [ENTRY_W-1:0] drain_entry = `WF_ROB.prs_wf_drain_entry;
  reg [ENTRY_W-1:0] rd_entry;  // entry read by the last drain

  always @(posedge clk) begin
    if (drain_go) begin
      rd_entry <= drain_entry;
    end
  end

  // Slot table fields
  function automatic [BEAT_W-1:0] len_of(input [SLOT_W-1:0] slot);
    len_of = slot_len[slot*BEAT_W+:BEAT_W];
  endfunction

  function automatic [BEAT_W-1:0] q_len_of(input [SLOT_W-1:0] slot);
    q_len_of = q_len[slot*BEAT_W+:BEAT_W];
  endfunction

  function automatic [LAP_W-1:0] lap_of(input [ID_W-1:0] id);
    lap_of = id_lap[id*LAP_W+:LAP_W];
  endfunction

  function automatic [BEAT_W-1:0] beat_of(input [ID_W-1:0] id);
    beat_of = id_beat[id*BEAT_W+:BEAT_W];
  endfunction

  function automatic [LAP_W-1:0] head_of(input [ID_W-1:0] id);
    head_of = q_head[id*LAP_W+:LAP_W];
  endfunction

  function automatic [QCOUNT_W-1:0] count_of(input [ID_W-1:0] id);
    count_of = q_count[id*QCOUNT_W+:QCOUNT_W];
  endfunction

  function automatic [BEAT_W-1:0] place_of(input [ID_W-1:0] id);
    place_of = r_beat[id*BEAT_W+:BEAT_W];
  endfunction

  // Slot and beat counts
  reg [COUNT_W-1:0] busy_count;
  reg [COUNT_W-1:0] pend_count;
  integer count_index;

  always @(*) begin
    busy_count = {COUNT_W{1'b0}};
    pend_count = {COUNT_W{1'b0}};
    for (count_index = 0; count_index < SLOTS; count_index = count_index + 1) begin
      busy_count = busy_count + {{(COUNT_W - 1) {1'b0}}, busy[count_index]};
      pend_count = pend_count + {{(COUNT_W - 1) {1'b0}}, pend[count_index]};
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
  function automatic [1:0] symbol(input [ENTRY_W-1:0] entry);
    symbol = {second_in_rob && (entry == second_entry), first_in_rob && (entry == first_entry)};
  endfunction

  function automatic err_ok(input [ENTRY_W-1:0] entry, input err);
    err_ok = !(first_in_rob && (entry == first_entry) && (err != u_env.first_err))
        && !(second_in_rob && (entry == second_entry) && (err != u_env.second_err));
  endfunction

  // Drain order from the drain pointer.
  function automatic [ENTRY_W-1:0] order(input [ENTRY_W-1:0] entry);
    order = {entry[ENTRY_W-1:BEAT_W] - drain_slot, entry[BEAT_W-1:0]};
  endfunction

  // A tag still on the port sits in a burst its ID has asked for and not
  // finished, at or after the beat the port has reached.
  function automatic requested_ok(input [ENTRY_W-1:0] entry);
    reg [SLOT_W-1:0] slot;
    reg [ID_W-1:0] id;
    reg [LAP_W-1:0] ahead;
    begin
      slot = entry[ENTRY_W-1:BEAT_W];
      id = slot[ID_W-1:0];
      ahead = slot[SLOT_W-1:ID_W] - head_of(id);
      requested_ok = busy[slot] && pend[slot] && !(v1 && (entry1 == entry))
          && (entry[BEAT_W-1:0] <= len_of(slot)) && ({1'b0, ahead} < count_of(id))
          && ((ahead != {LAP_W{1'b0}}) || (entry[BEAT_W-1:0] >= place_of(id)));
    end
  endfunction

  // ENTRY STATE
  wire [ENTRIES-1:0] arrived;
  wire [ENTRIES-1:0] live;
  wire [ENTRIES-1:0] in_skid;
  wire [ENTRIES-1:0] in_ram;

  genvar e;
  genvar b;
  genvar k;
  genvar j;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam [ENTRY_W-1:0] ENTRY = e;
      localparam [SLOT_W-1:0] SLOT = ENTRY[ENTRY_W-1:BEAT_W];
      localparam [BEAT_W-1:0] BEAT = ENTRY[BEAT_W-1:0];
      localparam [ID_W-1:0] ID = SLOT[ID_W-1:0];
      localparam [LAP_W-1:0] LAP = SLOT[SLOT_W-1:ID_W];
      localparam integer BANK = e % 2;
      localparam integer WORD = e / 2;

      assign arrived[e] = busy[SLOT] && (!pend[SLOT]
          || ((LAP == lap_of(ID)) && (BEAT < beat_of(ID)))) && (BEAT <= len_of(SLOT));
      assign live[e] = arrived[e] && !((SLOT == drain_slot) && (BEAT < drain_beat));
      assign in_ram[e] = live[e] && !(v2 && (entry2 == ENTRY)) && !in_skid[e];

      i_s2_live :
      assert property (@(posedge clk) !(rst_n && v2 && (entry2 == ENTRY)) || live[e]);

      i_skid_live :
      assert property (@(posedge clk)
          !(rst_n && in_skid[e]) || (live[e] && !(v2 && (entry2 == ENTRY))));

      i_ram_data :
      assert property (@(posedge clk)
          !(rst_n && in_ram[e])
          || (`WF_ROB.g_bank[BANK].u_ram.u_view.words[WORD*2+:2] == symbol(ENTRY)));

      i_err_held :
      assert property (@(posedge clk)
          !(rst_n && live[e] && !(v2 && (entry2 == ENTRY))) || err_ok(ENTRY, beat_err[e]));
    end

    for (b = 0; b < 2; b = b + 1) begin : g_skid
      wire [1:0] held = `WF_ROB.g_bank[b].skid_held;
      wire [1:0] read_sel = `WF_ROB.g_bank[b].skid_read_sel;
      wire [1:0] write_sel = `WF_ROB.g_bank[b].skid_write_sel;
      wire [2*SKID_W-1:0] entries = `WF_ROB.g_bank[b].skid_entries;
      wire [1:0] read_next = {read_sel[0], read_sel[1]};
      wire [BANK_AW-1:0] addr0 = entries[2+:BANK_AW];
      wire [BANK_AW-1:0] addr1 = entries[SKID_W+2+:BANK_AW];

      i_skid_pointers :
      assert property (@(posedge clk)
          !rst_n || (((read_sel == 2'b01) || (read_sel == 2'b10))
          && (write_sel == ((held == read_sel) ? read_next : read_sel))
          && ((held == 2'b00) || (held == read_sel) || (held == 2'b11))));

      for (k = 0; k < 2; k = k + 1) begin : g_held
        wire [BANK_AW-1:0] addr = entries[k*SKID_W+2+:BANK_AW];
        wire [1:0] data = entries[k*SKID_W+:2];

        i_skid_data :
        assert property (@(posedge clk)
            !(rst_n && held[k]) || (live[{addr, b[0]}] && (data == symbol({addr, b[0]}))));
      end

      i_skid_unique :
      assert property (@(posedge clk) !(rst_n && (held == 2'b11) && (addr0 == addr1)));

      for (e = 0; e < ENTRIES / 2; e = e + 1) begin : g_match
        assign in_skid[e*2+b] = (held[0] && (addr0 == e)) || (held[1] && (addr1 == e));
      end
    end

    for (e = 0; e < IDS; e = e + 1) begin : g_id
      localparam [ID_W-1:0] ID = e;
      wire [LAP_W-1:0] lap = lap_of(ID);
      wire [BEAT_W-1:0] beat = beat_of(ID);
      wire [LAP_W-1:0] head = head_of(ID);
      wire [QCOUNT_W-1:0] count = count_of(ID);
      wire [BEAT_W-1:0] place = place_of(ID);
      wire here1 = v1 && (id1 == ID);
      wire ar_here = `WF_ISSUE.prs_wf_ar_valid && (`WF_ISSUE.prs_wf_ar_id == ID);
      wire [SLOT_W-1:0] lap_slot = {lap, ID};
      reg [QCOUNT_W-1:0] id_pend;
      integer lap_index;

      always @(*) begin
        id_pend = {QCOUNT_W{1'b0}};
        for (lap_index = 0; lap_index < LAPS; lap_index = lap_index + 1) begin
          id_pend = id_pend + {{LAP_W{1'b0}}, pend[lap_index*IDS+e]};
        end
      end

      i_port_place :
      assert property (@(posedge clk)
          !rst_n || ({head, place} == (here1 ? (end1 ? {lap + 1'b1, {BEAT_W{1'b0}}}
          : {lap, beat + 1'b1}) : {lap, beat})));

      i_pend_count :
      assert property (@(posedge clk)
          !rst_n || ((count <= LAPS)
          && (id_pend == count + {{LAP_W{1'b0}}, ar_here} + {{LAP_W{1'b0}}, here1 && end1})));

      // The pending bursts of an ID are the laps from the one taking beats.
      for (j = 0; j < LAPS; j = j + 1) begin : g_window
        localparam [LAP_W-1:0] STEP = j;
        wire [LAP_W-1:0] window_lap = lap + STEP;
        wire [LAP_W-1:0] open_lap = head + STEP;

        i_pend_window :
        assert property (@(posedge clk)
            !rst_n || (pend[{window_lap, ID}] == (j < id_pend)));

        i_open_lengths :
        assert property (@(posedge clk)
            !(rst_n && (j < count)) || (q_len_of({open_lap, ID}) == len_of({open_lap, ID})));
      end

      i_beat_window :
      assert property (@(posedge clk)
          !rst_n || ((pend[lap_slot] || (beat == {BEAT_W{1'b0}}))
          && (!pend[lap_slot] || (beat <= len_of(lap_slot)))));

      // The next burst of this ID goes to the lap after its pending ones.
      wire [ID_W-1:0] next_offset = ID - issue_slot[ID_W-1:0];
      wire [SLOT_W-1:0] next_slot = issue_slot + {{LAP_W{1'b0}}, next_offset};

      i_idle_port :
      assert property (@(posedge clk)
          !(rst_n && (count == {QCOUNT_W{1'b0}})) || (place == {BEAT_W{1'b0}}));

      i_next_lap :
      assert property (@(posedge clk)
          !rst_n || (next_slot[SLOT_W-1:ID_W] == lap + id_pend[LAP_W-1:0]));
    end

    for (e = 0; e < SLOTS; e = e + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT = e;

      i_busy_window :
      assert property (@(posedge clk)
          !rst_n || (busy[e] == ({1'b0, SLOT - drain_slot} < busy_count)));
    end
  endgenerate

  i_stage1 :
  assert property (@(posedge clk)
      !(rst_n && v1) || (busy[slot1] && pend[slot1] && (beat1 <= len_of(slot1))
      && (`WF_ROB.prs_wf_r_data_s1 == symbol(entry1)) && err_ok(entry1, `WF_ROB.prs_wf_r_err_s1)));

  i_stage2 :
  assert property (@(posedge clk)
      !(rst_n && v2) || ((`WF_ROB.prs_wf_w_data_s2 == symbol(entry2))
      && err_ok(entry2, `WF_ROB.prs_wf_w_err_s2)));

  i_read_stage :
  assert property (@(posedge clk)
      !(rst_n && rd_valid) || ((rd_bank == rd_entry[0]) && ((rd_bank
      ? `WF_ROB.g_bank[1].u_ram.u_view.read_word : `WF_ROB.g_bank[0].u_ram.u_view.read_word)
      == {rd_second, rd_first}) && !`WF_ROB.prs_wf_rd_resp_s2[0]
      && (!rd_first || (`WF_ROB.prs_wf_rd_resp_s2[1] == u_env.first_err))
      && (!rd_second || (`WF_ROB.prs_wf_rd_resp_s2[1] == u_env.second_err))));

  i_slots :
  assert property (@(posedge clk)
      !rst_n || (((pend & ~busy) == {SLOTS{1'b0}}) && (`WF_ROB.prs_wf_flight == pend_count)
      && (pend_count <= FLIGHT) && (`WF_ROB.prs_wf_flight_full == (pend_count == FLIGHT))
      && ((issue_slot - drain_slot) == busy_count[SLOT_W-1:0])));

  i_drain_idle :
  assert property (@(posedge clk)
      !(rst_n && !busy[drain_slot]) || (drain_beat == {BEAT_W{1'b0}}));

  i_drain :
  assert property (@(posedge clk)
      !(rst_n && busy[drain_slot]) || ((drain_beat <= len_of(drain_slot))
      && (!pend[drain_slot] || ((drain_slot[SLOT_W-1:ID_W] == lap_of(drain_slot[ID_W-1:0]))
      && (drain_beat <= beat_of(drain_slot[ID_W-1:0]))))));

  wire [ID_W-1:0] ar_slot_id = ar_slot[ID_W-1:0];
  wire [QCOUNT_W-1:0] ar_slot_count = count_of(ar_slot_id);
  wire [LAP_W-1:0] ar_slot_lap = head_of(ar_slot_id) + ar_slot_count[LAP_W-1:0];

  i_address :
  assert property (@(posedge clk)
      !(rst_n && `WF_ISSUE.prs_wf_ar_valid) || (busy[ar_slot] && pend[ar_slot]
      && (`WF_ISSUE.prs_wf_ar_id == ar_slot_id) && (`WF_ISSUE.prs_wf_ar_len == len_of(ar_slot))
      && (ar_slot[SLOT_W-1:ID_W] == ar_slot_lap)));

  i_first_requested :
  assert property (@(posedge clk)
      !(rst_n && (first_state == 2'd1)) || (requested_ok(first_entry) && !arrived[first_entry]));

  i_second_requested :
  assert property (@(posedge clk)
      !(rst_n && (second_state == 2'd1)) || (requested_ok(second_entry) && !arrived[second_entry]));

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
