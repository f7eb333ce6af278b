// Residual and offset terms of one row, summed per lane third, stages s2 to s6.
module prs_cor_math #(
    parameter integer ACC_W = 40
) (
    input  wire               clk,
    // s2: residual row, slice values and offset operands
    input  wire               valid_s2,
    input  wire [       67:0] row_s2,
    input  wire [       31:0] q_s2,
    input  wire               res_en_s2,
    input  wire [        8:0] kw_s2,
    input  wire               by_index_s2,  // third from the index, else third_s2
    input  wire [        1:0] third_s2,
    input  wire [       23:0] ofs_s2,       // offset of each third
    input  wire [   3*24-1:0] mult_s2,      // group sum or token sum of each third
    input  wire               valid_s3,
    input  wire               valid_s4,
    input  wire               valid_s5,
    // s6: corrections of the three thirds
    output wire [3*ACC_W-1:0] sum_s6
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = PRS_RES_INDEX_W + 8;  // index and E4M3 value
  localparam integer PROD_W = 13;  // 4-bit significand times 9-bit value
  localparam integer TERM_W = 27;  // shifted by up to 14
  localparam integer PAIR_W = TERM_W + 1;
  localparam integer QUAD_W = TERM_W + 2;
  localparam integer OFS_PROD_W = 32;  // 8-bit offset times 24-bit sum
  localparam integer OFS_SHIFT = PRS_ACC_FRAC_R - PRS_OFS_FRAC;

  genvar e;
  genvar j;

  // S2: DECODE
  // E4M3 in units of 2^-9: significand (8 + m) << (e - 1), or m for e = 0.
  // The sign is applied to the value, so the product needs no negation.
  reg [9*4-1:0] sq_s3;
  reg [4*4-1:0] mant_s3;
  reg [4*4-1:0] shift_s3;
  reg [2*4-1:0] third_s3;
  reg [23:0] ofs_s3;
  reg [3*24-1:0] mult_s3;

  wire [9*4-1:0] sq_s2;
  wire [4*4-1:0] mant_s2;
  wire [4*4-1:0] shift_s2;
  wire [2*4-1:0] thirds_s2;

  generate
    for (e = 0; e < 4; e = e + 1) begin : g_decode
      wire [ENTRY_W-1:0] entry = row_s2[e*ENTRY_W+:ENTRY_W];
      wire [8:0] index = entry[8:0];
      wire [7:0] value = entry[16:9];
      wire [3:0] exponent = value[6:3];
      wire normal = (exponent != 4'd0);
      // An index past the slice adds zero whatever the buffer holds there.
      wire live = res_en_s2 && (value != 8'h00) && (index < kw_s2);
      wire [8:0] q = {q_s2[e*8+7], q_s2[e*8+:8]};
      assign sq_s2[e*9+:9] = !live ? 9'd0 : value[7] ? (9'd0 - q) : q;
      assign mant_s2[e*4+:4] = {normal, value[2:0]};
      assign shift_s2[e*4+:4] = normal ? exponent - 4'd1 : 4'd0;
      assign thirds_s2[e*2+:2] = by_index_s2 ? index[8:7] : third_s2;
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_s2) begin
      sq_s3    <= sq_s2;
      mant_s3  <= mant_s2;
      shift_s3 <= shift_s2;
      third_s3 <= thirds_s2;
      ofs_s3   <= ofs_s2;
      mult_s3  <= mult_s2;
    end
  end

  // S3: PRODUCTS
  reg [TERM_W*4-1:0] term_s4;
  reg [2*4-1:0] third_s4;
  reg [OFS_PROD_W*3-1:0] ofs_prod_s4;

  wire [TERM_W*4-1:0] term_s3;
  wire [OFS_PROD_W*3-1:0] ofs_prod_s3;

  generate
    for (e = 0; e < 4; e = e + 1) begin : g_term
      wire signed [8:0] sq = sq_s3[e*9+:9];
      wire signed [4:0] mant = {1'b0, mant_s3[e*4+:4]};
      wire signed [PROD_W-1:0] product = sq * mant;
      wire signed [TERM_W-1:0] wide = {{(TERM_W - PROD_W) {product[PROD_W-1]}}, product};
      assign term_s3[e*TERM_W+:TERM_W] = wide <<< shift_s3[e*4+:4];
    end
    for (j = 0; j < 3; j = j + 1) begin : g_ofs
      wire signed [7:0] ofs = ofs_s3[j*8+:8];
      wire signed [23:0] mult = mult_s3[j*24+:24];
      wire signed [OFS_PROD_W-1:0] product = ofs * mult;
      assign ofs_prod_s3[j*OFS_PROD_W+:OFS_PROD_W] = product;
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_s3) begin
      term_s4     <= term_s3;
      third_s4    <= third_s3;
      ofs_prod_s4 <= ofs_prod_s3;
    end
  end

  // S4: PAIRS OF TERMS PER THIRD
  reg [PAIR_W*6-1:0] pair_s5;
  reg [OFS_PROD_W*3-1:0] ofs_prod_s5;

  wire [PAIR_W*6-1:0] pair_s4;

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_pair
      wire [PAIR_W-1:0] kept[0:3];
      for (e = 0; e < 4; e = e + 1) begin : g_keep
        wire [TERM_W-1:0] term = term_s4[e*TERM_W+:TERM_W];
        assign kept[e] = (third_s4[e*2+:2] == j) ? {term[TERM_W-1], term} : {PAIR_W{1'b0}};
      end
      assign pair_s4[(2*j)*PAIR_W+:PAIR_W]   = kept[0] + kept[1];
      assign pair_s4[(2*j+1)*PAIR_W+:PAIR_W] = kept[2] + kept[3];
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_s4) begin
      pair_s5     <= pair_s4;
      ofs_prod_s5 <= ofs_prod_s4;
    end
  end

  // S5: RESIDUAL SUM PER THIRD
  reg [QUAD_W*3-1:0] quad_s6;
  reg [OFS_PROD_W*3-1:0] ofs_prod_s6;

  wire [QUAD_W*3-1:0] quad_s5;

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_quad
      wire [PAIR_W-1:0] a = pair_s5[(2*j)*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] b = pair_s5[(2*j+1)*PAIR_W+:PAIR_W];
      assign quad_s5[j*QUAD_W+:QUAD_W] = {a[PAIR_W-1], a} + {b[PAIR_W-1], b};
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_s5) begin
      quad_s6     <= quad_s5;
      ofs_prod_s6 <= ofs_prod_s5;
    end
  end

  // S6: OFFSET TERM
  generate
    for (j = 0; j < 3; j = j + 1) begin : g_sum
      wire [QUAD_W-1:0] quad = quad_s6[j*QUAD_W+:QUAD_W];
      wire [OFS_PROD_W-1:0] prod = ofs_prod_s6[j*OFS_PROD_W+:OFS_PROD_W];
      wire [ACC_W-1:0] quad_wide = {{(ACC_W - QUAD_W) {quad[QUAD_W-1]}}, quad};
      wire [ACC_W-1:0] prod_wide = {
        {(ACC_W - OFS_PROD_W - OFS_SHIFT) {prod[OFS_PROD_W-1]}}, prod, {OFS_SHIFT{1'b0}}
      };
      assign sum_s6[j*ACC_W+:ACC_W] = quad_wide + prod_wide;
    end
  endgenerate

endmodule
