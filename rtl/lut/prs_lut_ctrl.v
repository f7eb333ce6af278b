// Array control: tile halves, writer, pass order and lane row entry.
module prs_lut_ctrl #(
    parameter integer TC_W         = 102,
    parameter integer QUARTERS     = 1,    // passes per tile and token, 4 at LANES = 24
    parameter integer CREDITS      = 16,
    parameter integer ROW_W        = 8,
    parameter integer WORD_INDEX_W = 5,    // word index bits, ACC_ADDR_W less the pass
    parameter integer ACC_ADDR_W   = 8,
    parameter integer CORRECT      = 0     // build R: lane rows take correction entries
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  prs_seq_flush,
    // tile commands
    input  wire                  prs_seq_tc_lut_valid,
    output reg                   prs_lut_tc_ready,
    input  wire [      TC_W-1:0] prs_seq_tc_lut,
    // lane rows
    input  wire                  prs_dec_lr_valid,
    output reg                   prs_lut_lr_ready,
    output wire                  prs_lut_wr_push,
    output wire                  prs_lut_wr_half,
    output wire [     ROW_W-1:0] prs_lut_wr_row,
    input  wire                  prs_lut_wr_room,
    input  wire                  prs_lut_wr_done,
    input  wire                  prs_lut_wr_done_half,
    // tile buffer read
    output reg                   prs_lut_rd_valid_s1,
    output reg                   prs_lut_rd_half_s1,
    output reg  [     ROW_W-1:0] prs_lut_rd_row_s1,
    output wire [           1:0] prs_lut_quarter_s2,
    // tables
    input  wire                  prs_tbl_tdone,
    output reg                   prs_lut_trel,
    output wire                  prs_lut_load,
    // credits and corrections
    input  wire                  prs_dq_credit,
    input  wire                  prs_lut_cv_ok,
    output wire                  prs_lut_cv_take,
    // accumulate control
    output wire                  prs_lut_valid_s5,
    output wire                  prs_lut_emit_s5,
    output wire                  prs_lut_end_s5,
    output wire [           2:0] prs_lut_mask_s5,
    output wire                  prs_lut_group_s5,
    output wire                  prs_lut_packed_s5,
    output wire                  prs_lut_start_s5,
    output wire [           1:0] prs_lut_quarter_s5,
    output wire [           2:0] prs_lut_token_s5,
    output wire [           7:0] prs_lut_rb_s5,
    output wire [     ROW_W-1:0] prs_lut_r0_s5,
    output wire [           2:0] prs_lut_lane0_s5,
    output wire [           1:0] prs_lut_nrows_s5,
    output wire                  prs_lut_new_a_s5,
    output wire                  prs_lut_straddle_s5,
    output wire                  prs_lut_write_a_s5,
    output wire                  prs_lut_write_b_s5,
    output wire                  prs_lut_read_s5,
    output wire [ACC_ADDR_W-1:0] prs_lut_addr_a_s5,
    output wire [ACC_ADDR_W-1:0] prs_lut_addr_b_s5
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam integer CNT_W = 9;  // lane rows of a tile, 1..256
  localparam integer PASS_W = 3;
  localparam integer QUARTER_W = 2;
  localparam integer ACC_ROW_W = ROW_W + 2;  // three accumulator rows per lane row
  localparam integer LAST_QUARTER_INDEX = QUARTERS - 1;
  localparam [QUARTER_W-1:0] LAST_QUARTER = LAST_QUARTER_INDEX[QUARTER_W-1:0];
  localparam [0:0] QUARTERED = (QUARTERS > 1);
  localparam integer BATCH_W = 4;
  localparam integer CREDIT_W = 5;
  localparam integer TBL_W = 2;

  // ACCUMULATE TIMING
  // Control reaches the accumulate stage at s5, a cycle ahead of the third
  // sums. That stage reads its word on arrival and writes it back at s9 (a
  // second word at s10) in stage registers of its own, so these are fixed.
  localparam integer LAST_STAGE = 5;
  localparam integer READ_AT = LAST_STAGE;
  localparam integer WRITE_AT = LAST_STAGE + 4;
  localparam integer RES_W = WRITE_AT + 1;  // reservations up to the second write

  // Word indices and the pass fill the accumulator address. The undefined
  // module stops elaboration when they do not.
  generate
    if (WORD_INDEX_W + PASS_W != ACC_ADDR_W) begin : g_address_check
      prs_lut_ctrl_address_unsupported u_address_check ();
    end
  endgenerate

  // INFO FIELDS
  localparam integer F_LAST_ROW = 0;
  localparam integer F_EMIT = 1;
  localparam integer F_GROUP = 2;
  localparam integer F_PACKED = 3;
  localparam integer F_START = 4;
  localparam integer F_MASK = 5;  // 3 bits
  localparam integer F_TOKEN = 8;  // 3 bits
  localparam integer F_RB = 11;  // 8 bits
  localparam integer F_R0 = 19;  // ROW_W bits
  localparam integer F_NROWS = F_R0 + ROW_W;  // 2 bits
  localparam integer F_NEW_A = F_NROWS + 2;
  localparam integer F_STRADDLE = F_NEW_A + 1;
  localparam integer F_WRITE_A = F_STRADDLE + 1;
  localparam integer F_WRITE_B = F_WRITE_A + 1;
  localparam integer F_READ = F_WRITE_B + 1;
  localparam integer F_ADDR_A = F_READ + 1;  // ACC_ADDR_W bits
  localparam integer F_END = F_ADDR_A + ACC_ADDR_W;
  localparam integer F_QUARTER = F_END + 1;  // 2 bits
  localparam integer F_LANE0 = F_QUARTER + QUARTER_W;  // 3 bits
  localparam integer INFO_W = F_LANE0 + 3;

  // TILE HALVES
  reg [TC_W-1:0] half_cmd[0:1];
  reg [1:0] half_loaded;
  reg [1:0] half_filled;
  reg [CNT_W-1:0] half_wrote[0:1];
  reg accept_half;

  // WRITER
  reg write_half;
  reg [ROW_W-1:0] write_row;

  // READER
  reg read_half;
  reg [PASS_W-1:0] read_pass;
  reg [QUARTER_W-1:0] read_quarter;
  reg [ROW_W-1:0] read_row;
  reg [TBL_W-1:0] tables_ready;
  reg spare_full;  // a complete table waits in the spare copy
  reg read_free;  // no pass still reads the read copy
  reg [CREDIT_W-1:0] credits;
  reg [RES_W:2] port_busy;  // bit k: accumulator port taken k cycles ahead

  // PIPELINE
  reg [LAST_STAGE:1] valid_q;
  reg [INFO_W-1:0] info_q[1:LAST_STAGE];
  reg release_s1;

  // COMMAND FIELDS OF THE READ HALF
  wire [TC_W-1:0] cmd = half_cmd[read_half];
  wire [7:0] cmd_rb = cmd[PRS_TC_RB+:8];
  wire [CNT_W-1:0] cmd_rows = cmd[PRS_TC_ROWS+:CNT_W];
  wire [6:0] cmd_groups = cmd[PRS_TC_GROUPS+:7];
  wire cmd_packed = cmd[PRS_TC_PACKED];
  wire [CNT_W-1:0] cmd_lrows = cmd[PRS_TC_LROWS+:CNT_W];
  wire [1:0] cmd_smode = cmd[PRS_TC_SMODE+:2];
  wire [BATCH_W-1:0] cmd_batch = cmd[PRS_TC_BATCH+:BATCH_W];
  wire cmd_rb_first = cmd[PRS_TC_RB_FIRST];
  wire cmd_rb_last = cmd[PRS_TC_RB_LAST];

  // LANE ROW AT ENTRY
  wire first_row = (read_row == {ROW_W{1'b0}});
  wire last_row = ({1'b0, read_row} == cmd_lrows - 1'b1);
  wire last_pass = ({1'b0, read_pass} == cmd_batch - 1'b1);
  wire first_quarter = (read_quarter == {QUARTER_W{1'b0}});
  wire last_quarter = (read_quarter == LAST_QUARTER);
  wire group_mode = (cmd_smode == PRS_SCALE_GROUP);
  wire closes = group_mode || cmd_rb_last;

  // Spans are sent only in the last quarter, so dequantize sees the same
  // bundles at every LANES value.
  wire emit = last_quarter && (closes || last_row);
  wire pass_end = last_quarter && last_row;

  wire [CNT_W-1:0] r0_wide = cmd_packed ? ({1'b0, read_row} + {read_row, 1'b0}) : {1'b0, read_row};
  wire [ROW_W-1:0] r0 = r0_wide[ROW_W-1:0];
  wire [CNT_W-1:0] rows_left = cmd_rows - r0_wide;
  wire [1:0] nrows = !cmd_packed ? 2'd1 : (rows_left >= 3) ? 2'd3 : rows_left[1:0];
  wire [2:0] row_mask = {nrows == 2'd3, nrows != 2'd1, 1'b1};
  wire [2:0] third_mask = {cmd_groups > 7'd64, cmd_groups > 7'd32, 1'b1};
  wire [2:0] mask = !closes ? 3'b000 : cmd_packed ? row_mask : group_mode ? third_mask : 3'b001;

  // ACCUMULATOR ROWS
  // A row span is carried across slices and quarters in the accumulator of
  // its row. A group span is carried across quarters only, in three
  // accumulator rows per lane row (one per lane third). One token is in
  // flight at a time then, so those rows use the token field of the address.
  wire row_mode = !group_mode;
  wire third_rows = QUARTERED && group_mode;
  wire use_acc = row_mode || QUARTERED;
  wire start = row_mode ? (cmd_rb_first && first_quarter) : first_quarter;
  wire finish = row_mode ? (cmd_rb_last && last_quarter) : last_quarter;
  wire [ACC_ROW_W-1:0] row_triple = {1'b0, read_row, 1'b0} + {2'b00, read_row};
  wire [ACC_ROW_W-1:0] acc_row = (cmd_packed || third_rows) ? row_triple : {2'b00, read_row};
  wire [1:0] acc_nrows = third_rows ? 2'd3 : nrows;

  // ACCUMULATOR WORDS
  // A lane row covers at most three consecutive rows, so it touches at most
  // two words and starts at most one new word.
  wire [2:0] lane0 = acc_row[2:0];
  wire [3:0] end_lane = {1'b0, lane0} + {2'b00, acc_nrows} - 4'd1;
  wire new_a = (lane0 == 3'd0);
  wire straddle = end_lane[3];
  wire finish_a = straddle || (end_lane[2:0] == 3'd7);
  wire need_read = use_acc && !start && (new_a || straddle);
  wire write_a = use_acc && !finish && (finish_a || last_row);
  wire write_b = use_acc && !finish && straddle && last_row;
  wire [ACC_ADDR_W-1:0] addr_a = third_rows ? {1'b0, acc_row[ACC_ROW_W-1:3]}
                                            : {read_pass, acc_row[WORD_INDEX_W+2:3]};
  wire [ACC_ADDR_W-1:0] addr_b = addr_a + 1'b1;
  wire [ACC_ADDR_W-1:0] addr_before = addr_a - 1'b1;
  wire [ACC_ADDR_W-1:0] read_addr = new_a ? addr_a : addr_b;
  wire [ACC_ADDR_W-1:0] read_addr_before = new_a ? addr_before : addr_a;

  // INTERLOCKS
  // A read must follow every earlier write of its word. Writes land
  // WRITE_AT and WRITE_AT + 1 cycles after entry and reads READ_AT cycles
  // after, so only lane rows still in the first five stages can collide.
  // A second-word write is matched by its first word against the word before
  // the read, so one decrement here replaces an increment in every stage.
  reg word_hit;
  integer stage;
  always @(*) begin
    word_hit = 1'b0;
    for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin
      if (valid_q[stage] && info_q[stage][F_WRITE_A]
          && (info_q[stage][F_ADDR_A+:ACC_ADDR_W] == read_addr)) begin
        word_hit = 1'b1;
      end
      if (valid_q[stage] && info_q[stage][F_WRITE_B]
          && (info_q[stage][F_ADDR_A+:ACC_ADDR_W] == read_addr_before)) begin
        word_hit = 1'b1;
      end
    end
  end

  wire port_free = !(need_read && port_busy[READ_AT])
                && !(write_a && port_busy[WRITE_AT])
                && !(write_b && port_busy[WRITE_AT+1]);

  // A lane row may enter in the cycle its write reaches the RAM, because its
  // read follows one cycle later. The first pass then keeps pace with the
  // writer instead of colliding with it on a bank every third cycle.
  wire [CNT_W-1:0] read_wrote = half_wrote[read_half];
  wire row_landing = prs_lut_wr_done && (prs_lut_wr_done_half == read_half)
                  && ({1'b0, read_row} == read_wrote);
  wire row_written = ({1'b0, read_row} < read_wrote) || row_landing;
  wire table_ok = !first_row || (tables_ready != {TBL_W{1'b0}});
  wire credit_ok = !emit || (credits != {CREDIT_W{1'b0}});

  // Corrections are added in the last quarter, where the thirds are read out,
  // so each third gets its entry once per tile and token.
  wire need_cv = (CORRECT != 0) && last_quarter;
  wire cv_ok = !need_cv || prs_lut_cv_ok;

  wire enter = half_loaded[read_half] && row_written && table_ok && credit_ok && cv_ok
            && port_free && !(need_read && word_hit) && !prs_seq_flush;

  wire [INFO_W-1:0] info_s0;
  assign info_s0[F_LAST_ROW]           = last_row;
  assign info_s0[F_EMIT]               = emit;
  assign info_s0[F_GROUP]              = group_mode;
  assign info_s0[F_PACKED]             = cmd_packed;
  assign info_s0[F_START]              = start;
  assign info_s0[F_MASK+:3]            = mask;
  assign info_s0[F_TOKEN+:3]           = read_pass;
  assign info_s0[F_RB+:8]              = cmd_rb;
  assign info_s0[F_R0+:ROW_W]          = r0;
  assign info_s0[F_NROWS+:2]           = acc_nrows;
  assign info_s0[F_NEW_A]              = new_a;
  assign info_s0[F_STRADDLE]           = straddle;
  assign info_s0[F_WRITE_A]            = write_a;
  assign info_s0[F_WRITE_B]            = write_b;
  assign info_s0[F_READ]               = need_read;
  assign info_s0[F_ADDR_A+:ACC_ADDR_W] = addr_a;
  assign info_s0[F_END]                = pass_end;
  assign info_s0[F_QUARTER+:QUARTER_W] = read_quarter;
  assign info_s0[F_LANE0+:3]           = lane0;

  // READER STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_half    <= 1'b0;
      read_pass    <= {PASS_W{1'b0}};
      read_quarter <= {QUARTER_W{1'b0}};
      read_row     <= {ROW_W{1'b0}};
    end else if (prs_seq_flush) begin
      read_half    <= 1'b0;
      read_pass    <= {PASS_W{1'b0}};
      read_quarter <= {QUARTER_W{1'b0}};
      read_row     <= {ROW_W{1'b0}};
    end else if (enter) begin
      if (last_row) begin
        read_row <= {ROW_W{1'b0}};
        if (!last_quarter) begin
          read_quarter <= read_quarter + 1'b1;
        end else if (last_pass) begin
          read_quarter <= {QUARTER_W{1'b0}};
          read_pass    <= {PASS_W{1'b0}};
          read_half    <= !read_half;
        end else begin
          read_quarter <= {QUARTER_W{1'b0}};
          read_pass    <= read_pass + 1'b1;
        end
      end else begin
        read_row <= read_row + 1'b1;
      end
    end
  end

  // TABLES AND CREDITS
  wire take_table = enter && first_row;
  wire take_credit = enter && emit;
  assign prs_lut_cv_take = enter && need_cv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_ready <= {TBL_W{1'b0}};
      credits      <= CREDITS[CREDIT_W-1:0];
    end else if (prs_seq_flush) begin
      tables_ready <= {TBL_W{1'b0}};
      credits      <= CREDITS[CREDIT_W-1:0];
    end else begin
      tables_ready <= tables_ready + {{(TBL_W - 1) {1'b0}}, prs_tbl_tdone}
          - {{(TBL_W - 1) {1'b0}}, take_table};
      credits <= credits + {{(CREDIT_W - 1) {1'b0}}, prs_dq_credit}
          - {{(CREDIT_W - 1) {1'b0}}, take_credit};
    end
  end

  // ACCUMULATOR PORT RESERVATIONS
  reg [RES_W:2] port_take;
  always @(*) begin
    port_take = {(RES_W - 1) {1'b0}};
    port_take[READ_AT] = enter && need_read;
    port_take[WRITE_AT] = enter && write_a;
    port_take[WRITE_AT+1] = enter && write_b;
  end
  /* verilator lint_off UNUSEDSIGNAL */  // the nearest slot is checked by no later entry
  wire [RES_W:2] port_all = port_busy | port_take;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy <= {(RES_W - 1) {1'b0}};
    end else if (prs_seq_flush) begin
      port_busy <= {(RES_W - 1) {1'b0}};
    end else begin
      port_busy <= {1'b0, port_all[RES_W:3]};
    end
  end

  // RELEASE
  // The last lane row of a pass reads its table at s3.
  wire last_read = valid_q[3] && info_q[3][F_LAST_ROW];

  // PIPELINE
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q             <= {LAST_STAGE{1'b0}};
      prs_lut_rd_valid_s1 <= 1'b0;
      release_s1          <= 1'b0;
      prs_lut_trel        <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_q             <= {LAST_STAGE{1'b0}};
      prs_lut_rd_valid_s1 <= 1'b0;
      release_s1          <= 1'b0;
      prs_lut_trel        <= 1'b0;
    end else begin
      valid_q             <= {valid_q[LAST_STAGE-1:1], enter};
      prs_lut_rd_valid_s1 <= enter;
      release_s1          <= enter && pass_end && last_pass;
      prs_lut_trel        <= last_read;
    end
  end

  always @(posedge clk) begin
    info_q[1]          <= info_s0;
    prs_lut_rd_half_s1 <= read_half;
    prs_lut_rd_row_s1  <= read_row;
    for (k = 2; k <= LAST_STAGE; k = k + 1) begin
      info_q[k] <= info_q[k-1];
    end
  end

  assign prs_lut_quarter_s2 = info_q[2][F_QUARTER+:QUARTER_W];
  assign prs_lut_load = spare_full && (read_free || last_read);

  // WRITER
  wire [CNT_W-1:0] write_lrows = half_cmd[write_half][PRS_TC_LROWS+:CNT_W];
  wire write_last = ({1'b0, write_row} == write_lrows - 1'b1);
  assign prs_lut_wr_push = prs_dec_lr_valid && prs_lut_lr_ready;
  assign prs_lut_wr_half = write_half;
  assign prs_lut_wr_row  = write_row;

  // HALF STATE
  // A half is released by the read of its last lane row, one cycle after
  // entry, so a new tile cannot be written under that read.
  wire          accept = prs_seq_tc_lut_valid && prs_lut_tc_ready;
  reg     [1:0] loaded_next;
  reg     [1:0] filled_next;
  reg           accept_half_next;
  reg           write_half_next;
  integer       h;

  always @(*) begin
    loaded_next      = half_loaded;
    filled_next      = half_filled;
    accept_half_next = accept_half;
    write_half_next  = write_half;
    if (release_s1) begin
      loaded_next[prs_lut_rd_half_s1] = 1'b0;
      filled_next[prs_lut_rd_half_s1] = 1'b0;
    end
    if (accept) begin
      loaded_next[accept_half] = 1'b1;
      accept_half_next         = !accept_half;
    end
    if (prs_lut_wr_push && write_last) begin
      filled_next[write_half] = 1'b1;
      write_half_next         = !write_half;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_loaded      <= 2'b00;
      half_filled      <= 2'b00;
      accept_half      <= 1'b0;
      write_half       <= 1'b0;
      write_row        <= {ROW_W{1'b0}};
      prs_lut_tc_ready <= 1'b0;
      prs_lut_lr_ready <= 1'b0;
      half_wrote[0]    <= {CNT_W{1'b0}};
      half_wrote[1]    <= {CNT_W{1'b0}};
    end else if (prs_seq_flush) begin
      half_loaded      <= 2'b00;
      half_filled      <= 2'b00;
      accept_half      <= 1'b0;
      write_half       <= 1'b0;
      write_row        <= {ROW_W{1'b0}};
      prs_lut_tc_ready <= 1'b0;
      prs_lut_lr_ready <= 1'b0;
      half_wrote[0]    <= {CNT_W{1'b0}};
      half_wrote[1]    <= {CNT_W{1'b0}};
    end else begin
      half_loaded <= loaded_next;
      half_filled <= filled_next;
      accept_half <= accept_half_next;
      write_half <= write_half_next;
      prs_lut_tc_ready <= !loaded_next[accept_half_next];
      prs_lut_lr_ready <= loaded_next[write_half_next] && !filled_next[write_half_next]
          && prs_lut_wr_room;
      if (prs_lut_wr_push) begin
        write_row <= write_last ? {ROW_W{1'b0}} : write_row + 1'b1;
      end
      for (h = 0; h < 2; h = h + 1) begin
        if (release_s1 && (prs_lut_rd_half_s1 == h[0])) begin
          half_wrote[h] <= {CNT_W{1'b0}};
        end else if (prs_lut_wr_done && (prs_lut_wr_done_half == h[0])) begin
          half_wrote[h] <= half_wrote[h] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      half_cmd[accept_half] <= prs_seq_tc_lut;
    end
  end

  // TABLE LOAD
  // A complete table moves from the spare copy to the read copy once the
  // pass before has made its last lookup, so passes find their tables in
  // the order they completed. The load comes a cycle after the tdone at the
  // earliest, which is also the earliest edge at which the builder's next
  // write can land, and the read copy takes the spare copy from before that
  // edge. A pass starts only after its tdone, so its first lookup comes two
  // cycles after the load or later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_full <= 1'b0;
      read_free  <= 1'b1;
    end else if (prs_seq_flush) begin
      spare_full <= 1'b0;
      read_free  <= 1'b1;
    end else begin
      spare_full <= prs_tbl_tdone || (spare_full && !prs_lut_load);
      read_free  <= !prs_lut_load && (read_free || last_read);
    end
  end

  // ACCUMULATE CONTROL
  wire [INFO_W-1:0] info_s5 = info_q[LAST_STAGE];
  assign prs_lut_valid_s5    = valid_q[LAST_STAGE];
  assign prs_lut_emit_s5     = info_s5[F_EMIT];
  assign prs_lut_end_s5      = info_s5[F_END];
  assign prs_lut_mask_s5     = info_s5[F_MASK+:3];
  assign prs_lut_group_s5    = info_s5[F_GROUP];
  assign prs_lut_packed_s5   = info_s5[F_PACKED];
  assign prs_lut_start_s5    = info_s5[F_START];
  assign prs_lut_quarter_s5  = info_s5[F_QUARTER+:QUARTER_W];
  assign prs_lut_token_s5    = info_s5[F_TOKEN+:3];
  assign prs_lut_rb_s5       = info_s5[F_RB+:8];
  assign prs_lut_r0_s5       = info_s5[F_R0+:ROW_W];
  assign prs_lut_lane0_s5    = info_s5[F_LANE0+:3];
  assign prs_lut_nrows_s5    = info_s5[F_NROWS+:2];
  assign prs_lut_new_a_s5    = info_s5[F_NEW_A];
  assign prs_lut_straddle_s5 = info_s5[F_STRADDLE];
  assign prs_lut_write_a_s5  = info_s5[F_WRITE_A];
  assign prs_lut_write_b_s5  = info_s5[F_WRITE_B];
  assign prs_lut_read_s5     = info_s5[F_READ];
  assign prs_lut_addr_a_s5   = info_s5[F_ADDR_A+:ACC_ADDR_W];
  assign prs_lut_addr_b_s5   = info_s5[F_ADDR_A+:ACC_ADDR_W] + 1'b1;

endmodule
