// Bound checker of the group sum adder.
module prs_dq_wadd_chk #(
    parameter integer SUM_W  = 74,
    parameter integer TERM_W = 61,
    parameter integer WIN_W  = 65
) (
    input wire              clk,
    input wire [ SUM_W-1:0] sum_in,
    input wire [TERM_W-1:0] term,
    input wire [ SUM_W-1:0] sum_out,
    input wire [ WIN_W-1:0] larger_win_s3,
    input wire [ WIN_W-1:0] smaller_op_s3,
    input wire              subtract_s3,
    input wire [ WIN_W-1:0] norm_s7,
    input wire              zero_s7
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAT = PRS_DQ_WADD_LAT;
  localparam integer SIG_W = PRS_DQ_SUM_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer TERM_SIG_W = TERM_W - 1 - EXP_W;

  // OPERANDS IN FORM
  // The adder has no valid, so an output is judged only when the operands it
  // came from were in form: a significand with its leading one, or zero. The
  // sum's zero must also have a zero exponent.
  wire [SIG_W-1:0] sum_sig = sum_in[SIG_W-1:0];
  wire [TERM_SIG_W-1:0] term_sig = term[TERM_SIG_W-1:0];
  wire sum_zero = (sum_sig == '0);
  wire term_zero = (term_sig == '0);
  wire sum_ok = sum_sig[SIG_W-1] || (sum_zero && sum_in[SIG_W+:EXP_W] == '0);
  wire term_ok = term_sig[TERM_SIG_W-1] || term_zero;
  wire both_minus_zero = sum_zero && term_zero && sum_in[SUM_W-1] && term[TERM_W-1];

  // Warm-up flags start clear, so no stage is judged on a value before time zero.
  reg [LAT-1:0] ok_pipe;
  reg [LAT-1:0] minus_zero_pipe;

  initial begin
    ok_pipe = '0;
    minus_zero_pipe = '0;
  end

  always @(posedge clk) begin
    ok_pipe <= {ok_pipe[LAT-2:0], sum_ok && term_ok};
    minus_zero_pipe <= {minus_zero_pipe[LAT-2:0], both_minus_zero};
  end

  // ALIGNED OPERANDS
  // The larger magnitude goes first, so a subtraction never borrows.
  wire [WIN_W:0] difference = {1'b0, larger_win_s3} + {1'b0, smaller_op_s3} + (WIN_W + 1)'(subtract_s3);

  a_no_borrow :
  assert property (@(posedge clk) disable iff ($time == 0)
      (ok_pipe[2] && subtract_s3) |-> difference[WIN_W]);

  // NORMALIZED SUM
  a_norm_lead :
  assert property (@(posedge clk) disable iff ($time == 0) ok_pipe[6] |-> (norm_s7[WIN_W-1] || zero_s7));

  // RESULT
  // A nonzero result has its leading one, a zero has a zero exponent, and a
  // zero is -0 only when both operands were -0.
  wire [SIG_W-1:0] out_sig = sum_out[SIG_W-1:0];
  wire out_zero = (out_sig == '0);

  a_sum_lead :
  assert property (@(posedge clk) disable iff ($time == 0)
      ok_pipe[LAT-1] |-> (out_sig[SIG_W-1] || (out_zero && sum_out[SIG_W+:EXP_W] == '0)));

  a_sum_zero_sign :
  assert property (@(posedge clk) disable iff ($time == 0)
      (ok_pipe[LAT-1] && out_zero && sum_out[SUM_W-1]) |-> minus_zero_pipe[LAT-1]);

endmodule

bind prs_dq_wadd prs_dq_wadd_chk #(
    .SUM_W (SUM_W),
    .TERM_W(TERM_W),
    .WIN_W (WIN_W)
) u_prs_dq_wadd_chk (
    .clk          (clk),
    .sum_in       (sum_in),
    .term         (term),
    .sum_out      (sum_out),
    .larger_win_s3(larger_win_s3),
    .smaller_op_s3(smaller_op_s3),
    .subtract_s3  (subtract_s3),
    .norm_s7      (norm_s7),
    .zero_s7      (zero_s7)
);
