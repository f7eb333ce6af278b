// Product of two internal floats, rounded to 24 significant bits.
module prs_dq_fmul (
    clk,
    a,
    b,
    prod
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;

  // PORTS
  input wire clk;
  input wire [FP_W-1:0] a;
  input wire [FP_W-1:0] b;
  output wire [FP_W-1:0] prod;

  localparam integer HALF_W = 12;

  // STAGE 1: PARTIAL PRODUCTS
  reg [SIG_W+HALF_W-1:0] pp_lo_s1;
  reg [SIG_W+HALF_W-1:0] pp_hi_s1;
  reg [EXP_W-1:0] exp_s1;
  reg sign_s1;

  always @(posedge clk) begin
    pp_lo_s1 <= a[SIG_W-1:0] * b[HALF_W-1:0];
    pp_hi_s1 <= a[SIG_W-1:0] * b[SIG_W-1:HALF_W];
    exp_s1   <= a[SIG_W+:EXP_W] + b[SIG_W+:EXP_W];
    sign_s1  <= a[FP_W-1] ^ b[FP_W-1];
  end

  // STAGE 2: SUM
  reg [2*SIG_W-1:0] prod_s2;
  reg [EXP_W-1:0] exp_s2;
  reg sign_s2;

  always @(posedge clk) begin
    prod_s2 <= {{HALF_W{1'b0}}, pp_lo_s1} + {pp_hi_s1, {HALF_W{1'b0}}};
    exp_s2  <= exp_s1;
    sign_s2 <= sign_s1;
  end

  // STAGE 3: NORMALIZE AND ROUND
  wire high = prod_s2[2*SIG_W-1];
  wire [SIG_W-1:0] kept = high ? prod_s2[47:24] : prod_s2[46:23];
  wire round_bit = high ? prod_s2[23] : prod_s2[22];
  wire sticky = high ? (|prod_s2[22:0]) : (|prod_s2[21:0]);
  wire increment = round_bit & (sticky | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};
  wire [EXP_W-1:0] exp_norm = exp_s2 + {{(EXP_W - 1) {1'b0}}, high};
  wire zero = ~prod_s2[2*SIG_W-1] & ~prod_s2[2*SIG_W-2];

  reg [FP_W-1:0] prod_s3;

  always @(posedge clk) begin
    if (zero) begin
      prod_s3 <= {sign_s2, {EXP_W{1'b0}}, {SIG_W{1'b0}}};
    end else if (rounded[SIG_W]) begin
      prod_s3 <= {sign_s2, exp_norm + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      prod_s3 <= {sign_s2, exp_norm, rounded[SIG_W-1:0]};
    end
  end

  assign prod = prod_s3;

endmodule
