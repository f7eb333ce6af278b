  // These make the properties inductive. Tiles are counted modulo 4 from
  // the read tile, and at most two are in flight, one per half.
  wire [TILE_W-1:0] d_tc = tc_count - read_tile;
  wire [TILE_W-1:0] d_write = write_tile - read_tile;
  wire [TILE_W-1:0] d_land = land_tile - read_tile;
  wire [TILE_W-1:0] d_tag = tag_tile - read_tile;
  wire [READ_W-1:0] reader_at = rd_valid_s1 ? read_after : read_at;  // entry pointer, s0
  wire [1:0] loaded = dut_ctrl.half_loaded;
  wire [1:0] filled = dut_ctrl.half_filled;
  wire [2*PRS_TC_W-1:0] half_cmd = dut_ctrl.u_view.half_cmd;
  wire [17:0] half_wrote = dut_ctrl.u_view.half_wrote;
  wire [3:0] ctrl_quarter = dut_ctrl.u_view.quarter;
  wire [1:0] queue_count = dut_buf.queue_count;
  wire [1:0] queue_read = dut_buf.u_queue.read_sel;
  wire [1:0] queue_write = dut_buf.u_queue.write_sel;
  wire [2*ENTRY_W-1:0] queue_entries = dut_buf.u_queue.entries;

  // TILES IN FLIGHT
  i_tile_window :
  assert property (@(posedge clk)
      !rst_n || ((d_tc <= 2'd2) && (d_write <= d_tc) && (d_land <= d_write)
      && ((land_tile != write_tile) || (land_row <= write_row))));

  i_write_pointer :
  assert property (@(posedge clk)
      !rst_n || ((write_tile == tc_count) ? (write_row == {ROW_W{1'b0}})
      : ({1'b0, write_row} < lrows_of(write_tile))));

  i_land_pointer :
  assert property (@(posedge clk)
      !rst_n || ((land_tile == tc_count) ? (land_row == {ROW_W{1'b0}})
      : ({1'b0, land_row} < lrows_of(land_tile))));

  i_read_pointer :
  assert property (@(posedge clk)
      !rst_n || ((read_tile == tc_count)
      ? ((read_pass == 3'd0) && (read_quarter == 2'd0) && (read_row == {ROW_W{1'b0}}))
      : (({1'b0, read_row} < lrows_of(read_tile)) && ({1'b0, read_pass} < batch_of(read_tile))
      && (read_quarter <= LAST_QUARTER) && (lrows_of(read_tile) != 0)
      && (lrows_of(read_tile) <= MAX_LROWS) && (batch_of(read_tile) != 4'd0)
      && (batch_of(read_tile) <= MAX_BATCH))));

  // A tile still being landed is in its first quarter pass, behind the
  // landings.
  i_read_behind :
  assert property (@(posedge clk)
      !(rst_n && (read_tile != tc_count) && (land_tile == read_tile))
      || ((read_pass == 3'd0) && (read_quarter == 2'd0) && (read_row <= land_row)));

  // HALVES
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      wire [TILE_W-1:0] tile = (read_tile[0] == h[0]) ? read_tile : read_tile + 1'b1;
      wire [TILE_W-1:0] place = (read_tile[0] == h[0]) ? 2'd0 : 2'd1;
      wire held = (place < d_tc);
      wire [8:0] landed = !held ? 9'd0 : (place < d_land) ? 9'(lrows_of(tile))
          : (place == d_land) ? 9'(land_row) : 9'd0;

      i_shape :
      assert property (@(posedge clk)
          !(rst_n && held) || ((lrows_of(tile) != 0) && (lrows_of(tile) <= MAX_LROWS)
          && (batch_of(tile) != 4'd0) && (batch_of(tile) <= MAX_BATCH)));

      i_half_state :
      assert property (@(posedge clk)
          !rst_n || ((loaded[h] == held) && (filled[h] == (held && (place < d_write)))
          && (half_wrote[h*9+:9] == landed)));

      i_half_cmd :
      assert property (@(posedge clk)
          !(rst_n && held)
          || (half_cmd[h*PRS_TC_W+:PRS_TC_W] == command(lrows_of(tile), batch_of(tile))));

      // Only the words of lane rows landed for the tile in flight are
      // known. Every other word is free, stale tags included, because the
      // reader must not reach it.
      genvar b;
      genvar a;
      for (b = 0; b < 2; b = b + 1) begin : g_bank
        for (a = 0; a < BANK_WORDS / 2; a = a + 1) begin : g_word
          localparam [ROW_W-1:0] ROW = ROW_W'(2 * a + b);
          wire [LROW_W-1:0] word = dut_buf.g_bank[b].u_ram.words[(h*BANK_WORDS/2+a)*LROW_W+:LROW_W];

          i_ram_word :
          assert property (@(posedge clk)
              !(rst_n && (9'(ROW) < landed)) || (word == data_of({tile, ROW})));
        end
      end
    end
  endgenerate

  // CONTROL
  i_writer :
  assert property (@(posedge clk)
      !rst_n || ((dut_ctrl.write_half == write_tile[0]) && (dut_ctrl.write_row == write_row)
      && (dut_ctrl.accept_half == tc_count[0]) && (!tc_ready || !loaded[tc_count[0]])
      && (!lr_ready || (loaded[write_tile[0]] && !filled[write_tile[0]]
      && (queue_count != 2'd2)))));

  i_reader :
  assert property (@(posedge clk)
      !rst_n || ({dut_ctrl.read_half, dut_ctrl.read_pass, dut_ctrl.read_quarter, dut_ctrl.read_row}
      == {reader_at[READ_W-TILE_W], reader_at[READ_W-TILE_W-1:0]}));

  i_pipeline :
  assert property (@(posedge clk)
      !rst_n || ((dut_ctrl.valid_q[1] == rd_valid_s1) && (dut_ctrl.valid_q[2] == valid_s2)
      && (dut_ctrl.release_s1 == (rd_valid_s1 && read_tile_end))
      && (!rd_valid_s1 || (ctrl_quarter[1:0] == read_quarter))
      && (!valid_s2 || (ctrl_quarter[3:2] == part_s2))));

  // WRITE QUEUE
  wire head_index = queue_read[1];
  wire [ENTRY_W-1:0] head_entry = queue_entries[head_index*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] next_entry = queue_entries[(!head_index)*ENTRY_W+:ENTRY_W];
  wire [POS_W-1:0] land_after2 = next_row(land_after);

  i_queue_pointers :
  assert property (@(posedge clk)
      !rst_n || (((queue_read == 2'b01) || (queue_read == 2'b10)) && (queue_count <= 2'd2)
      && (queue_write == ((queue_count == 2'd1) ? {queue_read[0], queue_read[1]} : queue_read))
      && (dut_buf.u_queue.valid == (queue_count != 2'd0))));

  i_queue_count :
  assert property (@(posedge clk)
      !rst_n || ((queue_count == 2'd0) ? (land_at == write_at)
      : (queue_count == 2'd1) ? (land_after == write_at) : (land_after2 == write_at)));

  i_queue_head :
  assert property (@(posedge clk)
      !(rst_n && (queue_count != 2'd0))
      || (head_entry == {land_tile[0], land_row, data_of(land_at)}));

  i_queue_next :
  assert property (@(posedge clk)
      !(rst_n && (queue_count == 2'd2))
      || (next_entry == {land_after[ROW_W], land_after[ROW_W-1:0], data_of(land_after)}));

  // TAG
  wire tag_landed = (d_tag < d_land) || ((tag_tile == land_tile) && (tag_row < land_row));

  i_tag_queued :
  assert property (@(posedge clk)
      !(rst_n && (tag_state == TAG_QUEUED)) || ((d_tag < d_tc)
      && (((queue_count != 2'd0) && (land_at == {tag_tile, tag_row}))
      || ((queue_count == 2'd2) && (land_after == {tag_tile, tag_row})))));

  i_tag_ram :
  assert property (@(posedge clk)
      !(rst_n && (tag_state == TAG_RAM)) || ((d_tag < d_tc) && tag_landed
      && ({1'b0, tag_row} < lrows_of(tag_tile))));

  i_tag_state :
  assert property (@(posedge clk) !rst_n || (tag_state != 2'd3));

  // READ DATA AT S2
  wire [LROW_W-1:0] word_s2 = dut_buf.read_bank_s2 ? dut_buf.g_bank[1].u_ram.rdata_reg
                                                  : dut_buf.g_bank[0].u_ram.rdata_reg;
  wire read_q_s2 = dut_buf.read_bank_s2 ? dut_buf.g_bank[1].u_ram.read_q
                                        : dut_buf.g_bank[0].u_ram.read_q;

  i_read_s2 :
  assert property (@(posedge clk)
      !(rst_n && valid_s2) || ((dut_buf.read_bank_s2 == bank_s2) && read_q_s2
      && (word_s2 == (tagged_s2 ? pattern : {LROW_W{1'b0}}))));
