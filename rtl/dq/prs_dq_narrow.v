// Round a group sum to an internal float of 24 significant bits.
module prs_dq_narrow (
    clk,
    sum,
    value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;
  localparam integer SUM_SIG_W = PRS_DQ_SUM_SIG_W;
  localparam integer SUM_W = PRS_DQ_SUM_W;
  localparam integer REM_W = SUM_SIG_W - SIG_W;  // bits below the kept significand

  // PORTS
  input wire clk;
  input wire [SUM_W-1:0] sum;
  output wire [FP_W-1:0] value;

  // STAGE 1: ROUND
  wire [SIG_W-1:0] kept = sum[SUM_SIG_W-1:REM_W];
  wire round_bit = sum[REM_W-1];
  wire rest = |sum[REM_W-2:0];
  wire increment = round_bit & (rest | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};
  wire sign = sum[SUM_W-1];
  wire [EXP_W-1:0] exp = sum[SUM_SIG_W+:EXP_W];

  reg [FP_W-1:0] value_s1;

  always @(posedge clk) begin
    if (!sum[SUM_SIG_W-1]) begin
      value_s1 <= {sign, {EXP_W{1'b0}}, {SIG_W{1'b0}}};
    end else if (rounded[SIG_W]) begin
      value_s1 <= {sign, exp + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      value_s1 <= {sign, exp, rounded[SIG_W-1:0]};
    end
  end

  assign value = value_s1;

endmodule
