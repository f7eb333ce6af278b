// Bound checker of the table builder.
module prs_tbl_chk #(
    parameter integer BUILD_R  = 0,
    parameter integer LANES    = 96,
    parameter integer JI_W     = 309,
    parameter integer TC_W     = 102,
    parameter integer JI_BATCH = 0,
    parameter integer JI_K     = 21,
    parameter integer TC_SLOT  = 0,
    parameter integer TC_LAST  = 77,
    parameter integer VAL_W    = 10,
    parameter integer DATA_W   = 400
) (
    input wire              clk,
    input wire              rst_n,
    input wire              prs_seq_flush,
    /* verilator lint_off UNUSEDSIGNAL */  // K and batch of the job record only
    input wire [2*JI_W-1:0] prs_seq_job_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              prs_seq_tc_tbl_valid,
    input wire              prs_tbl_tc_ready,
    input wire [  TC_W-1:0] prs_seq_tc_tbl,
    input wire [      31:0] prs_act_base,
    input wire [       7:0] prs_act_tokens,
    input wire              prs_tbl_sp_rd_valid,
    input wire [      15:0] prs_tbl_sp_rd_addr,
    input wire              prs_tbl_free_valid,
    input wire [      16:0] prs_tbl_free_bytes,
    input wire              prs_tbl_tw_valid,
    input wire [       6:0] prs_tbl_tw_lane,
    input wire              prs_tbl_tw_rep,
    input wire [DATA_W-1:0] prs_tbl_tw_data,
    input wire              prs_tbl_tdone,
    input wire              prs_lut_trel,
    input wire              prs_tbl_qs_valid,
    input wire [       3:0] prs_tbl_qs_chunk,
    input wire              prs_tbl_qs_last,
    // internal state
    input wire [       1:0] prs_tbl_credits,
    input wire              prs_tbl_bank_s5,
    input wire              prs_tbl_free_s1,
    input wire              prs_tbl_issue_s0,
    input wire              prs_tbl_take_s0,
    input wire              prs_tbl_slot_s0,
    input wire [       2:0] prs_tbl_token_s0,
    input wire              prs_tbl_valid_s3,
    input wire [       3:0] prs_tbl_left_s4
);

  localparam logic signed [VAL_W-1:0] MAX_ENTRY = 4 * 127;
  localparam logic [6:0] LAST_LANE_PACKED = 7'd31;
  localparam logic [6:0] LAST_LANE_UNPACKED = 7'(LANES - 1);
  localparam bit QUARTERED = (LANES != 96);

  function automatic bit entries_in_range(input logic [DATA_W-1:0] data);
    logic signed [VAL_W-1:0] value;
    for (int entry = 0; entry < DATA_W / VAL_W; entry++) begin
      value = data[entry*VAL_W+:VAL_W];
      if (value > MAX_ENTRY || value < -MAX_ENTRY) return 1'b0;
    end
    return 1'b1;
  endfunction

  // BANK OF THE TABLE WRITE
  // The bank does not leave the builder. It is taken from stage 5, a cycle
  // ahead of the write it goes with.
  logic write_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
    end else begin
      write_bank <= prs_tbl_bank_s5;
    end
  end

  // BANK OWNERSHIP MODEL
  // A bank belongs to the array from its tdone to its trel, and releases come
  // back in the order the banks were completed.
  logic [1:0] held;
  logic       release_bank;
  logic [6:0] expected_lane;
  logic       expected_bank;
  logic       pass_rep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held          <= 2'b00;
      release_bank  <= 1'b0;
      expected_lane <= 7'd0;
      expected_bank <= 1'b0;
      pass_rep      <= 1'b0;
    end else if (prs_seq_flush) begin
      held          <= 2'b00;
      release_bank  <= 1'b0;
      expected_lane <= 7'd0;
      expected_bank <= 1'b0;
      pass_rep      <= 1'b0;
    end else begin
      if (prs_tbl_tdone) begin
        held[write_bank] <= 1'b1;
      end
      if (prs_lut_trel) begin
        held[release_bank] <= 1'b0;
        release_bank       <= !release_bank;
      end
      if (prs_tbl_tw_valid) begin
        pass_rep      <= prs_tbl_tw_rep;
        expected_lane <= prs_tbl_tdone ? 7'd0 : prs_tbl_tw_lane + 7'd1;
        if (prs_tbl_tdone) begin
          expected_bank <= !expected_bank;
        end
      end
    end
  end

  // READ OWNER
  logic       read_slot;
  logic [2:0] read_token;

  always_ff @(posedge clk) begin
    if (prs_tbl_issue_s0) begin
      read_slot  <= prs_tbl_slot_s0;
      read_token <= prs_tbl_token_s0;
    end
  end

  wire [15:0] read_k16 = read_slot ? prs_seq_job_info[JI_W+JI_K+:16] : prs_seq_job_info[JI_K+:16];
  wire [3:0] read_batch = read_slot ? prs_seq_job_info[JI_W+JI_BATCH+:4]
                                    : prs_seq_job_info[JI_BATCH+:4];
  wire [15:0] read_base = read_slot ? prs_act_base[16+:16] : prs_act_base[0+:16];
  wire [3:0] read_tokens = read_slot ? prs_act_tokens[4+:4] : prs_act_tokens[0+:4];
  wire [19:0] read_k = {4'd0, read_k16};
  wire [19:0] read_reserved = read_k * read_batch;
  wire [15:0] read_offset = prs_tbl_sp_rd_addr - read_base;
  wire [19:0] token_start = read_k * read_token;

  // CREDITS
  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_credits <= 2'd2);

  a_take_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_take_s0 |-> prs_tbl_credits != 2'd0);

  a_release_needs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_trel |-> held[release_bank]);

  // TABLE WRITES
  a_write_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_tw_valid |-> !held[write_bank]);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tw_valid |-> (prs_tbl_tw_lane == expected_lane) && (write_bank == expected_bank));

  a_write_rep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_tbl_tw_valid && expected_lane != 7'd0) |-> prs_tbl_tw_rep == pass_rep);

  a_tdone_last_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tw_valid |-> prs_tbl_tdone ==
          (prs_tbl_tw_lane == (prs_tbl_tw_rep ? LAST_LANE_PACKED : LAST_LANE_UNPACKED)));

  // A quarter table holds one group per lane, so it is never replicated.
  generate
    if (QUARTERED) begin : g_quarter_rep
      a_quarter_no_rep :
      assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_tw_valid |-> !prs_tbl_tw_rep);
    end
  endgenerate

  a_tdone_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_tdone |-> prs_tbl_tw_valid);

  a_entries_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_tw_valid |-> entries_in_range(
      prs_tbl_tw_data
  ));

  // SCRATCHPAD READS
  a_read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_sp_rd_valid |-> {4'd0, read_offset} < read_reserved);

  a_read_own_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_sp_rd_valid |-> ({4'd0, read_offset} >= token_start) &&
          ({4'd0, read_offset} < token_start + read_k));

  a_read_token_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_sp_rd_valid |-> read_tokens > {1'b0, read_token});

  a_chunk_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_valid_s3 |-> prs_tbl_left_s4 <= 4'd1);

  // SLICE VALUES
  // The chunks of one tile and token end with exactly one last, which comes
  // before the tdone of the token's last quarter table, and together they
  // hold the whole slice: chunks 0 to 3 of a packed tile, 0 to 11 otherwise.
  localparam integer QUARTERS = 96 / LANES;
  logic [11:0] chunks_seen;
  logic [ 1:0] tdone_quarter;
  logic        last_open;

  wire  [11:0] chunk_bit = 12'b1 << prs_tbl_qs_chunk;
  wire  [11:0] chunks_now = chunks_seen | (prs_tbl_qs_valid ? chunk_bit : 12'd0);
  wire         token_tdone = prs_tbl_tdone && (tdone_quarter == 2'(QUARTERS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunks_seen   <= '0;
      tdone_quarter <= '0;
      last_open     <= 1'b0;
    end else if (prs_seq_flush) begin
      chunks_seen   <= '0;
      tdone_quarter <= '0;
      last_open     <= 1'b0;
    end else begin
      chunks_seen <= prs_tbl_qs_last ? 12'd0 : chunks_now;
      if (prs_tbl_tdone) begin
        tdone_quarter <= token_tdone ? 2'd0 : tdone_quarter + 2'd1;
      end
      if (prs_tbl_qs_last) begin
        last_open <= 1'b1;
      end else if (token_tdone) begin
        last_open <= 1'b0;
      end
    end
  end

  generate
    if (BUILD_R == 0) begin : g_qs_idle
      a_qs_build_r_only :
      assert property (@(posedge clk) disable iff (!rst_n) !prs_tbl_qs_valid);
    end else begin : g_qs_tdone
      a_qs_last_before_tdone :
      assert property (@(posedge clk) disable iff (!rst_n) token_tdone |-> last_open);
    end
  endgenerate

  a_qs_chunk_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_qs_valid |-> prs_tbl_qs_chunk < 4'd12);

  a_qs_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_qs_last |-> prs_tbl_qs_valid);

  a_qs_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_qs_last |-> !last_open);

  a_qs_whole_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_qs_last |-> (chunks_now == 12'h00F) || (chunks_now == 12'hFFF));

  // FREE
  a_free_with_last_write :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_free_valid |-> prs_tbl_tdone);

  a_free_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_free_valid |-> (prs_tbl_free_bytes != 17'd0) && (prs_tbl_free_bytes <= 17'd65536));

  // The activation unit reserves whole words for every job.
  a_free_whole_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_free_valid |-> (prs_tbl_free_bytes[4:0] == 5'd0));

  // FREE COUNT MODEL
  // The last tile command of a job queues the job's B * K from its record,
  // and every free takes the oldest. The count register holds B * K in the
  // cycle after the job's last read issues, and B * K rounded up to whole
  // words from then until the next job's last read, so it is checked on
  // every cycle and not only with the pulse.
  localparam integer RESERVE_DEPTH = 4;

  logic [19:0] reserve_bytes[RESERVE_DEPTH];
  logic [1:0] reserve_head;
  logic [1:0] reserve_tail;
  logic [2:0] reserve_count;
  logic [19:0] free_model;

  wire accept_slot = prs_seq_tc_tbl[TC_SLOT];
  wire [15:0] accept_k = accept_slot ? prs_seq_job_info[JI_W+JI_K+:16] : prs_seq_job_info[JI_K+:16];
  wire  [ 3:0] accept_batch = accept_slot ? prs_seq_job_info[JI_W+JI_BATCH+:4]
                                          : prs_seq_job_info[JI_BATCH+:4];
  wire [19:0] accept_bytes = {4'd0, accept_k} * accept_batch;
  wire reserve = prs_seq_tc_tbl_valid && prs_tbl_tc_ready && prs_seq_tc_tbl[TC_LAST];
  wire [19:0] head_bytes = reserve_bytes[reserve_head];
  wire [19:0] head_words = (head_bytes + 20'd31) & ~20'd31;
  wire [19:0] free_expected = prs_tbl_free_s1 ? head_bytes : free_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_head  <= '0;
      reserve_tail  <= '0;
      reserve_count <= '0;
      free_model    <= '0;
    end else if (prs_seq_flush) begin
      reserve_head  <= '0;
      reserve_tail  <= '0;
      reserve_count <= '0;
      free_model    <= '0;
    end else begin
      if (reserve) begin
        reserve_tail <= reserve_tail + 2'd1;
      end
      if (prs_tbl_free_valid) begin
        reserve_head <= reserve_head + 2'd1;
      end
      reserve_count <= reserve_count + 3'(reserve) - 3'(prs_tbl_free_valid);
      if (prs_tbl_free_s1) begin
        free_model <= head_words;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      reserve_bytes[reserve_tail] <= accept_bytes;
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) {3'd0, prs_tbl_free_bytes} == free_expected);

  a_free_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_tbl_free_s1 || prs_tbl_free_valid) |-> reserve_count != 3'd0);

  a_reserve_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve |-> reserve_count != 3'(RESERVE_DEPTH));

  // HANDSHAKE
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_seq_tc_tbl_valid && !prs_tbl_tc_ready && !prs_seq_flush) |=>
          (prs_seq_tc_tbl_valid && $stable(
      prs_seq_tc_tbl
  )));

  // RESET AND FLUSH
  // Checked from the second edge of a reset, because the flops start at
  // random values in simulation and only a reset edge clears them. The flag
  // itself starts low, or a reset held from time 0 would be checked at its
  // first edge.
  /* verilator lint_off PROCASSINIT */
  logic reset_held = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (rst_n)
      reset_held |-> !prs_tbl_tc_ready && !prs_tbl_sp_rd_valid && !prs_tbl_tw_valid &&
          !prs_tbl_tdone && !prs_tbl_free_valid);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_seq_flush |=> (prs_tbl_credits == 2'd2) && !prs_tbl_tc_ready && !prs_tbl_sp_rd_valid &&
          !prs_tbl_tw_valid && !prs_tbl_tdone && !prs_tbl_free_valid);

  // COVERAGE
  c_packed_table :
  cover property (@(posedge clk) disable iff (!rst_n) prs_tbl_tdone && prs_tbl_tw_rep);

  c_unpacked_table :
  cover property (@(posedge clk) disable iff (!rst_n) prs_tbl_tdone && !prs_tbl_tw_rep);

  c_both_banks_held :
  cover property (@(posedge clk) disable iff (!rst_n) held == 2'b11);

  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) prs_tbl_free_valid);

  generate
    if (BUILD_R != 0) begin : g_qs_cover
      c_qs_packed_slice :
      cover property (@(posedge clk) disable iff (!rst_n)
          prs_tbl_qs_last && (chunks_now == 12'h00F));
    end
  endgenerate

endmodule

bind prs_tbl prs_tbl_chk #(
    .BUILD_R (BUILD_R),
    .LANES   (LANES),
    .JI_W    (PRS_JI_W),
    .TC_W    (PRS_TC_W),
    .JI_BATCH(PRS_JI_BATCH),
    .JI_K    (PRS_JI_K),
    .TC_SLOT (PRS_TC_SLOT),
    .TC_LAST (PRS_TC_JOB_LAST),
    .VAL_W   (PRS_TBL_VAL_W),
    .DATA_W  (PRS_TBL_DATA_W)
) u_prs_tbl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prs_seq_flush       (prs_seq_flush),
    .prs_seq_job_info    (prs_seq_job_info),
    .prs_seq_tc_tbl_valid(prs_seq_tc_tbl_valid),
    .prs_tbl_tc_ready    (prs_tbl_tc_ready),
    .prs_seq_tc_tbl      (prs_seq_tc_tbl),
    .prs_act_base        (prs_act_base),
    .prs_act_tokens      (prs_act_tokens),
    .prs_tbl_sp_rd_valid (prs_tbl_sp_rd_valid),
    .prs_tbl_sp_rd_addr  (prs_tbl_sp_rd_addr),
    .prs_tbl_free_valid  (prs_tbl_free_valid),
    .prs_tbl_free_bytes  (prs_tbl_free_bytes),
    .prs_tbl_tw_valid    (prs_tbl_tw_valid),
    .prs_tbl_tw_lane     (prs_tbl_tw_lane),
    .prs_tbl_tw_rep      (prs_tbl_tw_rep),
    .prs_tbl_tw_data     (prs_tbl_tw_data),
    .prs_tbl_tdone       (prs_tbl_tdone),
    .prs_lut_trel        (prs_lut_trel),
    .prs_tbl_qs_valid    (prs_tbl_qs_valid),
    .prs_tbl_qs_chunk    (prs_tbl_qs_chunk),
    .prs_tbl_qs_last     (prs_tbl_qs_last),
    .prs_tbl_credits     (prs_tbl_credits),
    .prs_tbl_bank_s5     (prs_tbl_bank_s5),
    .prs_tbl_free_s1     (prs_tbl_free_s1),
    .prs_tbl_issue_s0    (prs_tbl_issue_s0),
    .prs_tbl_take_s0     (prs_tbl_take_s0),
    .prs_tbl_slot_s0     (prs_tbl_slot_s0),
    .prs_tbl_token_s0    (prs_tbl_token_s0),
    .prs_tbl_valid_s3    (prs_tbl_valid_s3),
    .prs_tbl_left_s4     (prs_tbl_left_s4)
);
