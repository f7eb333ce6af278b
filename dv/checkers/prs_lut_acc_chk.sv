// Bound checker of the span accumulate stage.
module prs_lut_acc_chk #(
    parameter integer ACC_W   = 32,
    parameter integer SUM_W   = 32,
    parameter integer FRAC_W  = 0,
    parameter integer CORRECT = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               prs_seq_flush,
    input wire               read_now,
    input wire               ram_we,
    input wire               read_s6,
    input wire               valid_s6,
    input wire               emit_s6,
    input wire               write_a_s6,
    input wire               write_b_s6,
    input wire               write_a_valid_s9,
    input wire               write_b_valid_s10,
    input wire [8*SUM_W-1:0] current_word,
    input wire               valid_s7,
    input wire               direct_s7,
    input wire               start_s7,
    input wire               new_a_s7,
    input wire               straddle_s7,
    input wire [3*SUM_W-1:0] picked_s7,
    input wire [3*SUM_W-1:0] term_s7,
    input wire [3*SUM_W-1:0] row_sum_s7,
    input wire               prs_lut_sp_valid,
    input wire [        2:0] prs_lut_sp_mask,
    input wire [3*ACC_W-1:0] prs_lut_sp_value,
    input wire               prs_lut_sp_end,
    input wire               group_s7
);

  localparam integer ROW_SUM_W = 23;  // K = 32,768
  localparam integer THIRD_W = 15;

  // ACCUMULATOR PORT
  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_now && ram_we));

  // The RAM's read data is defined only in the cycle after the read, so a
  // lane row that adds to a stored word must have read it itself, two
  // cycles before the add.
  reg read_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s7 <= 1'b0;
    end else begin
      read_s7 <= read_s6;
    end
  end

  a_stored_word_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_s7 && !direct_s7 && !start_s7 && (new_a_s7 || straddle_s7)) |-> read_s7);

  // STAGE 6 FLAGS
  // The stage 6 flags have no reset and follow stage 5 on every cycle, so
  // each may act only with its valid and only if no flush came since. The
  // copies below carry each flag with its valid to the stage that uses it.
  reg live_s7;
  reg emit_due_s7;
  reg emit_due_s8;
  reg emit_due_out;
  reg [9:7] write_a;
  reg [10:7] write_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s7 <= 1'b0;
      emit_due_s7 <= 1'b0;
      emit_due_s8 <= 1'b0;
      emit_due_out <= 1'b0;
      write_a <= 3'b000;
      write_b <= 4'b0000;
    end else if (prs_seq_flush) begin
      live_s7 <= 1'b0;
      emit_due_s7 <= 1'b0;
      emit_due_s8 <= 1'b0;
      emit_due_out <= 1'b0;
      write_a <= 3'b000;
      write_b <= 4'b0000;
    end else begin
      live_s7 <= valid_s6;
      emit_due_s7 <= valid_s6 && emit_s6;
      emit_due_s8 <= emit_due_s7;
      emit_due_out <= emit_due_s8;
      write_a <= {write_a[8:7], valid_s6 && write_a_s6};
      write_b <= {write_b[9:7], valid_s6 && write_b_s6};
    end
  end

  a_span_valid_s6 :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_sp_valid |-> emit_due_out);

  a_write_a_valid_s6 :
  assert property (@(posedge clk) disable iff (!rst_n) write_a_valid_s9 |-> write_a[9]);

  a_write_b_valid_s6 :
  assert property (@(posedge clk) disable iff (!rst_n) write_b_valid_s10 |-> write_b[10]);

  // The row flags of stage 7 act through the current word.
  a_word_update_valid_s6 :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(current_word) |-> $past(live_s7));

  // The read flag carries the valid of stage 5 instead, because the RAM
  // reads there even when a flush then clears stage 6.
  a_read_s6_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_s6 |-> $past(read_now));

  // SPANS
  a_empty_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_lut_sp_valid && (prs_lut_sp_mask == 3'b000)) |-> prs_lut_sp_end);

  // ROW SUMS
  // The row sums are formed in SUM_W bits, so no add may wrap there.
  genvar position;
  generate
    for (position = 0; position < 3; position = position + 1) begin : g_sum
      wire [SUM_W-1:0] picked = picked_s7[position*SUM_W+:SUM_W];
      wire [SUM_W-1:0] term = term_s7[position*SUM_W+:SUM_W];
      wire [SUM_W-1:0] sum = row_sum_s7[position*SUM_W+:SUM_W];
      wire [  SUM_W:0] wide = {picked[SUM_W-1], picked} + {term[SUM_W-1], term};

      a_sum_exact :
      assert property (@(posedge clk) disable iff (!rst_n) valid_s7 |-> (wide == {
        sum[SUM_W-1], sum
      }));
    end
  endgenerate

  // PARTIAL SUM WIDTHS
  // A build D value must be the sign extension of its stated width. A build R
  // span is the sign extension of its SUM_W-bit sum, whose adds are checked
  // above.
  generate
    if (CORRECT == 0) begin : g_widths
      for (position = 0; position < 3; position = position + 1) begin : g_position
        wire [ACC_W-1:0] value = prs_lut_sp_value[position*ACC_W+:ACC_W];
        wire [ACC_W-1:0] top_row = value >> (FRAC_W + ROW_SUM_W - 1);
        wire [ACC_W-1:0] top_third = value >> (FRAC_W + THIRD_W - 1);
        wire fits_row = (top_row == 0) || (top_row == ({ACC_W{1'b1}} >> (FRAC_W + ROW_SUM_W - 1)));
        wire fits_third = (top_third == 0)
            || (top_third == ({ACC_W{1'b1}} >> (FRAC_W + THIRD_W - 1)));

        a_value_width :
        assert property (@(posedge clk) disable iff (!rst_n)
            (prs_lut_sp_valid && prs_lut_sp_mask[position]) |->
            ($past(
            group_s7, 2
        ) ? fits_third : fits_row));
      end
    end else begin : g_no_widths
      /* verilator lint_off UNUSEDSIGNAL */  // build R spans are checked by their adds
      wire unused_spans = |{prs_lut_sp_value, group_s7};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule

bind prs_lut_acc prs_lut_acc_chk #(
    .ACC_W  (ACC_W),
    .SUM_W  (SUM_W),
    .FRAC_W (FRAC_W),
    .CORRECT(CORRECT)
) u_prs_lut_acc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prs_seq_flush    (prs_seq_flush),
    .read_now         (read_now),
    .ram_we           (ram_we),
    .read_s6          (read_s6),
    .valid_s6         (valid_s6),
    .emit_s6          (emit_s6),
    .write_a_s6       (write_a_s6),
    .write_b_s6       (write_b_s6),
    .write_a_valid_s9 (write_a_valid_s9),
    .write_b_valid_s10(write_b_valid_s10),
    .current_word     (current_word),
    .valid_s7         (valid_s7),
    .direct_s7        (direct_s7),
    .start_s7         (start_s7),
    .new_a_s7         (new_a_s7),
    .straddle_s7      (straddle_s7),
    .picked_s7        ({g_sum[2].picked, g_sum[1].picked, g_sum[0].picked}),
    .term_s7          ({g_sum[2].term, g_sum[1].term, g_sum[0].term}),
    .row_sum_s7       (row_sum),
    .prs_lut_sp_valid (prs_lut_sp_valid),
    .prs_lut_sp_mask  (prs_lut_sp_mask),
    .prs_lut_sp_value (prs_lut_sp_value),
    .prs_lut_sp_end   (prs_lut_sp_end),
    .group_s7         (group_s7)
);
