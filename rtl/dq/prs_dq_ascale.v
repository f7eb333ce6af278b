// Activation scale RNE_24(absmax * RNE_24(1 / 127)) as an internal float.
module prs_dq_ascale (
    clk,
    absmax,
    scale
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;

  // PORTS
  input wire clk;
  input wire [14:0] absmax;  // BF16 without its sign, which is always clear
  output wire [FP_W-1:0] scale;

  // RNE_24(1 / 127) is 0x810204 * 2^-30, whose significand has bits 23, 16, 9 and 2 set.
  localparam [EXP_W-1:0] EXP_OFFSET = 12'd134;  // BF16 bias plus 7

  // STAGE 1: PRODUCT
  wire [7:0] sig = {1'b1, absmax[6:0]};
  wire [31:0] product = ({24'd0, sig} << 23) + ({24'd0, sig} << 16) + ({24'd0, sig} << 9) +
      ({24'd0, sig} << 2);

  reg [31:0] product_s1;
  reg [EXP_W-1:0] exp_s1;
  reg zero_s1;

  always @(posedge clk) begin
    product_s1 <= product;
    exp_s1 <= {4'd0, absmax[14:7]} - EXP_OFFSET;
    zero_s1 <= (absmax[14:7] == 8'd0);
  end

  // STAGE 2: NORMALIZE AND ROUND
  wire high = product_s1[31];
  wire [SIG_W-1:0] kept = high ? product_s1[31:8] : product_s1[30:7];
  wire round_bit = high ? product_s1[7] : product_s1[6];
  wire sticky = high ? (|product_s1[6:0]) : (|product_s1[5:0]);
  wire increment = round_bit & (sticky | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};
  wire [EXP_W-1:0] exp_norm = exp_s1 + {{(EXP_W - 1) {1'b0}}, high};

  reg [FP_W-1:0] scale_s2;

  always @(posedge clk) begin
    if (zero_s1) begin
      scale_s2 <= {(EXP_W + SIG_W + 1) {1'b0}};
    end else if (rounded[SIG_W]) begin
      scale_s2 <= {1'b0, exp_norm + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      scale_s2 <= {1'b0, exp_norm, rounded[SIG_W-1:0]};
    end
  end

  assign scale = scale_s2;

endmodule
