// Group decode of one lane: table entry and mirror sign of the lookup.
module prs_lut_lane #(
    parameter integer INDEX_W = 6
) (
    input  wire               clk,
    input  wire [        7:0] prs_lut_group_s2,
    output reg  [INDEX_W-1:0] prs_lut_index_s3,
    output reg                prs_lut_neg_s3
);

  // TRITS
  // The engine codes a trit as 00, 01 or 11, so bit 0 is the magnitude and
  // bit 1 the sign.
  wire signed [6:0] trit_0 = prs_lut_group_s2[0] ? (prs_lut_group_s2[1] ? -7'sd1 : 7'sd1) : 7'sd0;
  wire signed [6:0] trit_1 = prs_lut_group_s2[2] ? (prs_lut_group_s2[3] ? -7'sd3 : 7'sd3) : 7'sd0;
  wire signed [6:0] trit_2 = prs_lut_group_s2[4] ? (prs_lut_group_s2[5] ? -7'sd9 : 7'sd9) : 7'sd0;
  wire signed [6:0] trit_3 = prs_lut_group_s2[6] ? (prs_lut_group_s2[7] ? -7'sd27 : 7'sd27) : 7'sd0;

  // PATTERN INDEX
  // v - 40 is the balanced-ternary value of the group. Its magnitude is the
  // entry number and its sign mirrors the entry.
  wire signed [6:0] offset = trit_0 + trit_1 + trit_2 + trit_3;
  wire [INDEX_W-1:0] magnitude = offset[6] ? -offset[INDEX_W-1:0] : offset[INDEX_W-1:0];

  always @(posedge clk) begin
    prs_lut_index_s3 <= magnitude;
    prs_lut_neg_s3   <= offset[6];
  end

endmodule
