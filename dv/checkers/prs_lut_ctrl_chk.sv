// Bound checker of the array control.
module prs_lut_ctrl_chk #(
    parameter integer CREDITS  = 16,
    parameter integer QUARTERS = 1,
    parameter integer ROW_W    = 8,
    parameter integer CNT_W    = 9,
    parameter integer CORRECT  = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             prs_seq_flush,
    input wire             prs_seq_tc_lut_valid,
    input wire             prs_lut_tc_ready,
    input wire             prs_dec_lr_valid,
    input wire             prs_lut_lr_ready,
    input wire             prs_lut_wr_push,
    input wire             prs_lut_wr_done,
    input wire             prs_lut_wr_done_half,
    input wire             prs_lut_rd_valid_s1,
    input wire             prs_lut_rd_half_s1,
    input wire             prs_tbl_tdone,
    input wire             prs_lut_trel,
    input wire             prs_dq_credit,
    input wire [      1:0] half_loaded,
    input wire [      1:0] half_filled,
    input wire             accept_half,
    input wire             write_half,
    input wire             read_half,
    input wire [ROW_W-1:0] read_row,
    input wire [      1:0] read_quarter,
    input wire [CNT_W-1:0] wrote_read_half,
    input wire [      4:0] credits,
    input wire [      1:0] tables_ready,
    input wire             enter,
    input wire             take_table,
    input wire             take_credit,
    input wire             last_row,
    input wire [CNT_W-1:0] cmd_lrows,
    input wire             prs_lut_cv_ok,
    input wire             prs_lut_cv_take
);

  localparam [4:0] CREDIT_MAX = CREDITS[4:0];
  localparam [1:0] LAST_QUARTER = 2'(QUARTERS - 1);

  // TILE HALF OWNERSHIP
  a_accept_into_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_seq_tc_lut_valid && prs_lut_tc_ready) |-> !half_loaded[accept_half]);

  a_write_into_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_lut_wr_push |-> (half_loaded[write_half] && !half_filled[write_half]));

  a_read_of_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_lut_rd_valid_s1 |-> half_loaded[prs_lut_rd_half_s1]);

  // A lane row enters at the earliest in the cycle its write lands.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter |-> ({1'b0, read_row} < wrote_read_half)
             || (prs_lut_wr_done && (prs_lut_wr_done_half == read_half)
                 && ({1'b0, read_row} == wrote_read_half)));

  a_filled_is_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (half_filled & ~half_loaded) == 2'b00);

  // CREDITS
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_MAX);

  a_credit_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_dq_credit |-> (credits < CREDIT_MAX) || take_credit);

  a_credit_spent_held :
  assert property (@(posedge clk) disable iff (!rst_n) take_credit |-> (credits != 0));

  // QUARTERS
  // Bundles leave only in the last quarter pass of a token, so dequantize
  // sees the same bundles at every LANES value.
  // With four quarters every value of the counter is legal.
  generate
    if (QUARTERS < 4) begin : g_quarter_bound
      a_quarter_bound :
      assert property (@(posedge clk) disable iff (!rst_n) read_quarter <= LAST_QUARTER);
    end
  endgenerate

  a_emit_last_quarter :
  assert property (@(posedge clk) disable iff (!rst_n) take_credit |-> read_quarter == LAST_QUARTER);

  a_quarter_at_row_zero :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush) $changed(
      read_quarter
  ) |-> (read_row == '0));

  // TABLES
  // Passes that hold a bank: started and not yet released.
  reg [2:0] banks_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      banks_held <= 3'd0;
    end else if (prs_seq_flush) begin
      banks_held <= 3'd0;
    end else begin
      banks_held <= banks_held + {2'b00, take_table} - {2'b00, prs_lut_trel};
    end
  end

  a_tables_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tables_ready <= 2);

  a_tdone_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tdone |-> (tables_ready < 2) || take_table);

  a_table_taken_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take_table |-> (tables_ready != 0));

  a_banks_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) banks_held <= 3'd2);

  a_trel_one_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_trel |-> (banks_held != 0));

  // CORRECTION ENTRIES
  // In build R each lane row of the last quarter takes exactly one entry, and
  // no other lane row takes any.
  wire consuming = (CORRECT != 0) && (read_quarter == LAST_QUARTER);
  reg [CNT_W-1:0] pass_takes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_takes <= '0;
    end else if (prs_seq_flush) begin
      pass_takes <= '0;
    end else if (enter && last_row) begin
      pass_takes <= '0;
    end else if (prs_lut_cv_take) begin
      pass_takes <= pass_takes + 1'b1;
    end
  end

  a_cv_take_at_entry :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_cv_take |-> enter && consuming);

  a_cv_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_cv_take |-> prs_lut_cv_ok);

  a_cv_one_per_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enter && last_row) |->
          (pass_takes + {{(CNT_W - 1) {1'b0}}, prs_lut_cv_take}) == (consuming ? cmd_lrows : '0));

  generate
    if (CORRECT != 0) begin : g_cv_cover
      c_cv_row_waits :
      cover property (@(posedge clk) disable iff (!rst_n)
          consuming && half_loaded[read_half] && !prs_lut_cv_ok);
    end
  endgenerate

  // STREAM HANDSHAKES
  a_tc_ready_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      prs_seq_flush
  ) |-> !prs_lut_tc_ready && !prs_lut_lr_ready);

  a_lr_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_dec_lr_valid && !prs_lut_lr_ready) |=> prs_dec_lr_valid);

endmodule

bind prs_lut_ctrl prs_lut_ctrl_chk #(
    .CREDITS (CREDITS),
    .QUARTERS(QUARTERS),
    .ROW_W   (ROW_W),
    .CORRECT (CORRECT)
) u_prs_lut_ctrl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prs_seq_flush       (prs_seq_flush),
    .prs_seq_tc_lut_valid(prs_seq_tc_lut_valid),
    .prs_lut_tc_ready    (prs_lut_tc_ready),
    .prs_dec_lr_valid    (prs_dec_lr_valid),
    .prs_lut_lr_ready    (prs_lut_lr_ready),
    .prs_lut_wr_push     (prs_lut_wr_push),
    .prs_lut_wr_done     (prs_lut_wr_done),
    .prs_lut_wr_done_half(prs_lut_wr_done_half),
    .prs_lut_rd_valid_s1 (prs_lut_rd_valid_s1),
    .prs_lut_rd_half_s1  (prs_lut_rd_half_s1),
    .prs_tbl_tdone       (prs_tbl_tdone),
    .prs_lut_trel        (prs_lut_trel),
    .prs_dq_credit       (prs_dq_credit),
    .half_loaded         (half_loaded),
    .half_filled         (half_filled),
    .accept_half         (accept_half),
    .write_half          (write_half),
    .read_half           (read_half),
    .read_row            (read_row),
    .read_quarter        (read_quarter),
    .wrote_read_half     (half_wrote[read_half]),
    .credits             (credits),
    .tables_ready        (tables_ready),
    .enter               (enter),
    .take_table          (take_table),
    .take_credit         (take_credit),
    .last_row            (last_row),
    .cmd_lrows           (cmd_lrows),
    .prs_lut_cv_ok       (prs_lut_cv_ok),
    .prs_lut_cv_take     (prs_lut_cv_take)
);
