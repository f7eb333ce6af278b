// Bound checker of the dequantize and write-back unit.
module prs_dq_chk #(
    parameter integer SPANS   = 3,
    parameter integer SUM_W   = 74,
    parameter integer TERM_W  = 53,
    parameter integer ADDR_W  = 40,
    parameter integer CREDITS = 16,
    parameter integer DEPTH   = 256,
    parameter integer CNT_W   = 9
) (
    input wire              clk,
    input wire              rst_n,
    input wire              prs_dq_tc_ready,
    input wire              prs_dq_sc_ready,
    input wire              prs_lut_sp_valid,
    input wire              prs_dq_credit,
    input wire              prs_seq_commit,
    input wire              prs_dq_aw_valid,
    input wire              prs_seq_dq_aw_ready,
    input wire [ADDR_W-1:0] prs_dq_aw_addr,
    input wire [       7:0] prs_dq_aw_len,
    input wire              prs_dq_w_valid,
    input wire              prs_seq_dq_w_ready,
    input wire [     511:0] prs_dq_w_data,
    input wire [      63:0] prs_dq_w_strb,
    input wire              prs_dq_w_last,
    input wire              prs_seq_dq_b_valid,
    input wire              prs_dq_st_valid,
    input wire              prs_seq_flush,
    input wire [ CNT_W-1:0] bundle_count,
    input wire [       1:0] commits,
    input wire              writer_active,
    input wire [       4:0] outstanding,
    input wire              op_fire,
    input wire              op_spread,
    input wire              op_last,
    input wire [       2:0] tc_pr_ptr,
    input wire [       2:0] tc_sc_ptr,
    input wire              pair_rd,
    input wire              pair_wr,
    input wire              pair_hazard,
    input wire              pair_need,
    input wire              pair_straddle,
    input wire              pair_hit,
    input wire              f0_fire,
    input wire              f0_end,
    input wire              ret_due,
    input wire              ret_busy,
    input wire              row_result,
    input wire              group_result,
    input wire              beat_held,
    input wire              obuf_rd_grant,
    input wire              bq_bypass,
    input wire              bq_ram_write,
    input wire [       1:0] bq_stage_count,
    input wire              bq_rd_pending,
    input wire [ CNT_W-1:0] bq_ram_count,
    input wire [       2:0] bq_head_count,
    input wire              chain_in_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire              chain_in_resume,      // read with one span per cycle
    input wire [19+SPANS:0] chain_in_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ SUM_W-1:0] chain_sum_in,
    input wire [TERM_W-1:0] chain_term,
    input wire [ SUM_W-1:0] chain_sum_out,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire              chain_out_valid,      // read with one span per cycle
    input wire [19+SPANS:0] chain_out_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              obuf_data_in,
    input wire              obuf_gather_valid,
    input wire              res_valid,
    input wire              res_end,
    input wire              res_half,
    input wire [       7:0] res_row,
    input wire [ SPANS-1:0] res_mask,
    input wire [       8:0] half_rows_0,
    input wire [       8:0] half_rows_1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  // Time zero is skipped by every property, because the random initial state
  // is evaluated there before any edge of rst_n has applied the reset. The
  // reset check samples rst_n on the clock, which the design flops use
  // asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0)
      !rst_n |-> !prs_dq_tc_ready && !prs_dq_sc_ready && !prs_dq_aw_valid && !prs_dq_w_valid);
  /* verilator lint_on SYNCASYNCNET */

  // AW CHANNEL
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_dq_aw_valid && !prs_seq_dq_aw_ready) |=>
      (prs_dq_aw_valid && $stable(
      prs_dq_aw_addr
  ) && $stable(
      prs_dq_aw_len
  )));

  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_dq_aw_valid |-> (prs_dq_aw_len <= 8'd15) && (prs_dq_aw_addr[5:0] == 6'd0) &&
      ({1'b0, prs_dq_aw_addr[11:6]} + {3'd0, prs_dq_aw_len[3:0]} <= 7'd63));

  // W CHANNEL
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_dq_w_valid && !prs_seq_dq_w_ready) |=>
      (prs_dq_w_valid && $stable(
      prs_dq_w_data
  ) && $stable(
      prs_dq_w_strb
  ) && $stable(
      prs_dq_w_last
  )));

  // W BEATS PER BURST
  reg [7:0] aw_lens[0:15];
  reg [3:0] aw_head;
  reg [3:0] aw_tail;
  reg [4:0] aw_queued;
  reg [7:0] w_beats;
  wire aw_fire = prs_dq_aw_valid && prs_seq_dq_aw_ready;
  wire w_fire = prs_dq_w_valid && prs_seq_dq_w_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head   <= 4'd0;
      aw_tail   <= 4'd0;
      aw_queued <= 5'd0;
      w_beats   <= 8'd0;
    end else if (prs_seq_flush) begin
      aw_head   <= 4'd0;
      aw_tail   <= 4'd0;
      aw_queued <= 5'd0;
      w_beats   <= 8'd0;
    end else begin
      if (aw_fire) begin
        aw_lens[aw_tail] <= prs_dq_aw_len;
        aw_tail <= aw_tail + 1'b1;
      end
      if (w_fire) begin
        w_beats <= prs_dq_w_last ? 8'd0 : w_beats + 1'b1;
        if (prs_dq_w_last) begin
          aw_head <= aw_head + 1'b1;
        end
      end
      aw_queued <= aw_queued + {4'd0, aw_fire} - {4'd0, w_fire && prs_dq_w_last};
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) w_fire |-> (aw_queued != 5'd0));

  a_w_last_position :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (w_fire && aw_queued != 5'd0) |-> (prs_dq_w_last == (w_beats == aw_lens[aw_head])));

  // RESPONSES
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_seq_dq_b_valid |-> (outstanding != 5'd0));

  a_status_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_dq_st_valid |=> !prs_dq_st_valid);

  // CREDITS
  // The queue must have room for every bundle the array can still send, and
  // a credit is kept back only for a bundle that is still queued.
  reg [5:0] credits_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_owed <= 6'd0;
    end else if (prs_seq_flush) begin
      credits_owed <= 6'd0;
    end else begin
      credits_owed <= credits_owed + {5'd0, prs_lut_sp_valid} - {5'd0, prs_dq_credit};
    end
  end

  a_bundle_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_lut_sp_valid |-> (int'(bundle_count) < DEPTH));

  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(credits_owed) <= CREDITS);

  a_room_for_credits :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(bundle_count) + CREDITS - int'(credits_owed) <= DEPTH);

  a_credit_kept_for_bundle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(credits_owed) <= int'(bundle_count) + int'(prs_dq_credit));

  // COMMITS
  // The next row block is committed only after the previous one reported, so a
  // commit never finds another commit waiting or a block being written.
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_seq_commit |-> (commits == 2'd0) && !writer_active);

  // TILE ORDER AND PAIR STORE
  a_scales_before_ops :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) op_fire |-> (tc_pr_ptr != tc_sc_ptr));

  a_pair_port :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(pair_rd && pair_wr));

  // A spread op's rows never write pairs, because a packed tile is always
  // the last slice of its row block.
  a_spread_last :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (op_fire && op_spread) |-> op_last);

  a_pair_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pair_rd |-> !pair_hazard);

  // A straddling op takes its lower rows from the held pair word, so that
  // word must be the one read or hit by the op before it.
  a_straddle_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (pair_need && pair_straddle) |-> pair_hit);

  // SPAN RETURNS AND RESULT ORDER
  // A returning span owns its load slot, and a pass's end op loads only after
  // every span of the pass has returned.
  a_return_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ret_due |-> !f0_fire);

  a_end_after_returns :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (f0_fire && f0_end) |-> !ret_busy);

  // STEP LATENCY
  // Step 0 adds its span's exact product to a +0 sum, so the product comes
  // out unchanged, widened to the sum's significand, one step latency later.
  // With one span per cycle a returning span meets the previous span of its
  // row at the chain output.
  localparam integer STEP_LAT = PRS_DQ_STEP_LAT;
  localparam integer TERM_SIG_W = TERM_W - 1 - PRS_DQ_EXP_W;
  localparam integer CTRL_FINAL = 6;  // control fields of prs_dq_fp
  localparam integer CTRL_TOKEN = 8;
  localparam integer CTRL_ROW = 11;

  wire step_from_zero = chain_in_valid && (chain_sum_in == '0) && chain_term[TERM_SIG_W-1];
  wire [SUM_W-1:0] term_as_sum = {chain_term, {(PRS_DQ_SUM_SIG_W - TERM_SIG_W) {1'b0}}};

  reg [STEP_LAT-1:0] step_check;
  reg [SUM_W-1:0] step_expect[0:STEP_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_check <= '0;
    end else begin
      step_check <= {step_check[STEP_LAT-2:0], step_from_zero};
    end
  end

  always @(posedge clk) begin
    step_expect[0] <= term_as_sum;
    for (stage = 1; stage < STEP_LAT; stage = stage + 1) begin
      step_expect[stage] <= step_expect[stage-1];
    end
  end

  a_step_latency :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      step_check[STEP_LAT-1] |-> (chain_sum_out == step_expect[STEP_LAT-1]));

  if (SPANS == 1) begin : g_return_check
    a_return_meets_step :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        (chain_in_valid && chain_in_resume) |-> chain_out_valid && !chain_out_ctrl[CTRL_FINAL] &&
        (chain_out_ctrl[CTRL_ROW+:8] == chain_in_ctrl[CTRL_ROW+:8]) &&
        (chain_out_ctrl[CTRL_TOKEN+:3] == chain_in_ctrl[CTRL_TOKEN+:3]));
  end

  a_one_result_path :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(row_result && group_result));

  a_w_from_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_dq_w_valid |-> beat_held);

  // The high word of a held beat is the output buffer's kept read word, so
  // no other read may be granted until the beat is taken
  a_high_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (beat_held && !w_fire) |-> !obuf_rd_grant);

  // OUTPUT BUFFER GATHER
  // The gathered word is not cleared when a pass starts, and a result whose
  // lanes cross a word while nothing is gathered would lose its lower lanes.
  // Both are safe only while every pass puts out its rows in order from row
  // 0 with no gap, up to the row count of its block, so stale rows sit where
  // the write strobes exclude them.
  reg [8:0] obuf_next_row;
  reg [8:0] mask_rows;
  integer lane;

  always @(*) begin
    mask_rows = 9'd0;
    for (lane = 0; lane < SPANS; lane = lane + 1) begin
      mask_rows = mask_rows + {8'd0, res_mask[lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_next_row <= 9'd0;
    end else if (prs_seq_flush || (res_valid && res_end)) begin
      obuf_next_row <= 9'd0;
    end else if (obuf_data_in) begin
      obuf_next_row <= {1'b0, res_row} + mask_rows;
    end
  end

  a_obuf_first_row :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (obuf_data_in && !obuf_gather_valid) |-> (res_row == 8'd0));

  a_obuf_lanes_low :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      obuf_data_in |-> res_mask[0] && ((res_mask & (res_mask + 1'b1)) == '0));

  a_obuf_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      obuf_data_in |-> ({1'b0, res_row} == obuf_next_row));

  a_obuf_rows_whole :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (res_valid && res_end && obuf_next_row != 9'd0) |->
      (obuf_next_row == (res_half ? half_rows_1 : half_rows_0)));

  // BUNDLE QUEUE
  // Every bundle is in exactly one place: the stage, the RAM, the read
  // in flight or the head FIFO. A read reserves its place in the head FIFO
  // when it is issued.
  a_bq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(bundle_count) == int'(bq_stage_count) + int'(bq_ram_count) + int'(bq_rd_pending) +
      int'(bq_head_count));

  a_bq_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) bq_ram_write |-> (int'(bq_ram_count) < DEPTH));

  a_bq_head_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || prs_seq_flush)
      (bq_bypass || bq_rd_pending) |-> (bq_head_count < 3'd3));

  // COVER
  c_bq_backlog :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) bq_ram_write && bq_ram_count != 0);
  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_seq_dq_b_valid && outstanding > 5'd1);
  c_pair_stall :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pair_hazard);
  c_span_return :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ret_due);
  c_spread_op :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) op_fire && op_spread);

endmodule

bind prs_dq prs_dq_chk #(
    .SPANS  (SPANS),
    .SUM_W  (PRS_DQ_SUM_W),
    .TERM_W (1 + PRS_DQ_EXP_W + ACC_W + 8),
    .ADDR_W (ADDR_W),
    .CREDITS(PRS_DQ_CREDITS),
    .DEPTH  (BUNDLE_DEPTH),
    .CNT_W  (BUNDLE_CNT_W)
) u_prs_dq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .prs_dq_tc_ready    (prs_dq_tc_ready),
    .prs_dq_sc_ready    (prs_dq_sc_ready),
    .prs_lut_sp_valid   (prs_lut_sp_valid),
    .prs_dq_credit      (prs_dq_credit),
    .prs_seq_commit     (prs_seq_commit),
    .prs_dq_aw_valid    (prs_dq_aw_valid),
    .prs_seq_dq_aw_ready(prs_seq_dq_aw_ready),
    .prs_dq_aw_addr     (prs_dq_aw_addr),
    .prs_dq_aw_len      (prs_dq_aw_len),
    .prs_dq_w_valid     (prs_dq_w_valid),
    .prs_seq_dq_w_ready (prs_seq_dq_w_ready),
    .prs_dq_w_data      (prs_dq_w_data),
    .prs_dq_w_strb      (prs_dq_w_strb),
    .prs_dq_w_last      (prs_dq_w_last),
    .prs_seq_dq_b_valid (prs_seq_dq_b_valid),
    .prs_dq_st_valid    (prs_dq_st_valid),
    .prs_seq_flush      (prs_seq_flush),
    .bundle_count       (bd_count),
    .commits            (commits),
    .writer_active      (writer_active),
    .outstanding        (u_write.out_count),
    .op_fire            (op_fire),
    .op_spread          (spread),
    .op_last            (tile_rb_last),
    .tc_pr_ptr          (tc_pr_ptr),
    .tc_sc_ptr          (tc_sc_ptr),
    .pair_rd            (u_fp.u_issue.pair_rd),
    .pair_wr            (u_fp.u_issue.pair_wr),
    .pair_hazard        (u_fp.u_issue.read_hazard),
    .pair_need          (u_fp.u_issue.pair_need),
    .pair_straddle      (u_fp.u_issue.straddle),
    .pair_hit           (u_fp.u_issue.pair_hit),
    .f0_fire            (u_fp.u_issue.f0_fire),
    .f0_end             (u_fp.u_issue.f0_end),
    .ret_due            (u_fp.u_issue.ret_due),
    .ret_busy           (u_fp.u_issue.ret_busy),
    .row_result         (u_fp.row_valid),
    .group_result       (u_fp.group_valid),
    .beat_held          (u_write.beat_held),
    .obuf_rd_grant      (u_obuf.rd_grant),
    .bq_bypass          (u_bundles.bypass),
    .bq_ram_write       (u_bundles.ram_write),
    .bq_stage_count     (u_bundles.stage_count),
    .bq_rd_pending      (u_bundles.rd_pending),
    .bq_ram_count       (u_bundles.ram_count),
    .bq_head_count      (u_bundles.head_count),
    .chain_in_valid     (u_fp.u_chain.in_valid),
    .chain_in_resume    (u_fp.u_chain.in_resume),
    .chain_in_ctrl      (u_fp.u_chain.in_ctrl),
    .chain_sum_in       (u_fp.u_chain.step_sum_in[0]),
    .chain_term         (u_fp.u_chain.step_term[0]),
    .chain_sum_out      (u_fp.u_chain.step_sum_out[0]),
    .chain_out_valid    (u_fp.u_chain.out_valid),
    .chain_out_ctrl     (u_fp.u_chain.out_ctrl),
    .obuf_data_in       (u_obuf.data_in),
    .obuf_gather_valid  (u_obuf.gather_valid),
    .res_valid          (res_valid),
    .res_end            (res_end),
    .res_half           (res_half),
    .res_row            (res_row),
    .res_mask           (res_mask),
    .half_rows_0        (half_rows[0]),
    .half_rows_1        (half_rows[1])
);

