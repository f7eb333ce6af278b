// Group decode of one lane: the entry and sign of each trit pair.
module prs_lut_lane (
    input  wire       clk,
    input  wire [7:0] prs_lut_group_s2,
    output reg  [2:0] prs_lut_low_s3,
    output reg        prs_lut_low_neg_s3,
    output reg  [2:0] prs_lut_high_s3,
    output reg        prs_lut_high_neg_s3
);

  // TRITS
  // The engine codes a trit as 00, 01 or 11, so bit 0 is the magnitude and
  // bit 1 the sign.
  wire signed [3:0] trit_0 = prs_lut_group_s2[0] ? (prs_lut_group_s2[1] ? -4'sd1 : 4'sd1) : 4'sd0;
  wire signed [3:0] trit_1 = prs_lut_group_s2[2] ? (prs_lut_group_s2[3] ? -4'sd3 : 4'sd3) : 4'sd0;
  wire signed [3:0] trit_2 = prs_lut_group_s2[4] ? (prs_lut_group_s2[5] ? -4'sd1 : 4'sd1) : 4'sd0;
  wire signed [3:0] trit_3 = prs_lut_group_s2[6] ? (prs_lut_group_s2[7] ? -4'sd3 : 4'sd3) : 4'sd0;

  // PAIR VALUES
  // Each pair is a balanced-ternary value from -4 to 4. Its magnitude picks
  // one of four entries, and a negative pair negates it.
  wire signed [3:0] low = trit_0 + trit_1;
  wire signed [3:0] high = trit_2 + trit_3;

  always @(posedge clk) begin
    prs_lut_low_s3      <= low[3] ? 3'd0 - low[2:0] : low[2:0];
    prs_lut_low_neg_s3  <= low[3];
    prs_lut_high_s3     <= high[3] ? 3'd0 - high[2:0] : high[2:0];
    prs_lut_high_neg_s3 <= high[3];
  end

endmodule
