// Product of a signed fixed-point sum and a BF16 scale, exact and rounded to 24 significant bits.
module prs_dq_imul #(
    parameter integer ACC_W  = 32,
    parameter integer FRAC_W = 0
) (
    clk,
    value,
    scale,
    prod,
    exact
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;

  // PORTS
  input wire clk;
  input wire [ACC_W-1:0] value;
  input wire [PRS_DQ_BF16_W-1:0] scale;
  output wire [FP_W-1:0] prod;
  output wire [EXP_W+ACC_W+8:0] exact;  // significand of ACC_W + 8 bits

  localparam integer PROD_W = ACC_W + 8;
  localparam integer LZ_W = 7;
  localparam [EXP_W-1:0] BF16_BIAS = 12'd127;
  localparam integer EXP_OFFSET_I = PROD_W - 1 - 7 - FRAC_W;  // product MSB over the scale LSB
  localparam [EXP_W-1:0] EXP_OFFSET = EXP_OFFSET_I[EXP_W-1:0];

  // STAGE 1: MAGNITUDE AND SCALE DECODE
  reg [ACC_W-1:0] mag_s1;
  reg [7:0] scale_sig_s1;
  reg [EXP_W-1:0] exp_s1;
  reg sign_s1;

  always @(posedge clk) begin
    mag_s1 <= value[ACC_W-1] ? (~value + 1'b1) : value;
    scale_sig_s1 <= (scale[14:7] == 8'd0) ? 8'd0 : {1'b1, scale[6:0]};
    exp_s1 <= {{(EXP_W - 8) {1'b0}}, scale[14:7]} - BF16_BIAS + EXP_OFFSET;
    sign_s1 <= value[ACC_W-1] ^ scale[15];
  end

  // STAGE 2: EXACT PRODUCT
  reg [PROD_W-1:0] prod_s2;
  reg [EXP_W-1:0] exp_s2;
  reg sign_s2;

  always @(posedge clk) begin
    prod_s2 <= mag_s1 * scale_sig_s1;
    exp_s2  <= exp_s1;
    sign_s2 <= sign_s1;
  end

  // STAGE 3: NORMALIZE
  reg [LZ_W-1:0] lead;
  integer i;
  always @(*) begin
    lead = PROD_W[LZ_W-1:0];
    for (i = 0; i < PROD_W; i = i + 1) begin
      if (prod_s2[i]) begin
        lead = PROD_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
  end

  reg [PROD_W-1:0] norm_s3;
  reg [EXP_W-1:0] exp_s3;
  reg sign_s3;

  always @(posedge clk) begin
    norm_s3 <= prod_s2 << lead;
    exp_s3  <= exp_s2 - {{(EXP_W - LZ_W) {1'b0}}, lead};
    sign_s3 <= sign_s2;
  end

  // STAGE 4: ROUND
  wire [SIG_W-1:0] kept = norm_s3[PROD_W-1:PROD_W-SIG_W];
  wire round_bit = norm_s3[PROD_W-SIG_W-1];
  wire sticky = |norm_s3[PROD_W-SIG_W-2:0];
  wire increment = round_bit & (sticky | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};

  reg [FP_W-1:0] prod_s4;
  reg [EXP_W+PROD_W:0] exact_s4;

  always @(posedge clk) begin
    exact_s4 <= {sign_s3, norm_s3[PROD_W-1] ? exp_s3 : {EXP_W{1'b0}}, norm_s3};
    if (!norm_s3[PROD_W-1]) begin
      prod_s4 <= {sign_s3, {EXP_W{1'b0}}, {SIG_W{1'b0}}};
    end else if (rounded[SIG_W]) begin
      prod_s4 <= {sign_s3, exp_s3 + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      prod_s4 <= {sign_s3, exp_s3, rounded[SIG_W-1:0]};
    end
  end

  assign prod  = prod_s4;
  assign exact = exact_s4;

endmodule
