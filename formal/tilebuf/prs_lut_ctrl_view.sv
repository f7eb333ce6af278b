// Packed view of the array control's arrays, which the proof cannot name.
module prs_lut_ctrl_view #(
    parameter integer TC_W  = 102,
    parameter integer CNT_W = 9
) (
    input wire [ TC_W-1:0] cmd0,
    input wire [ TC_W-1:0] cmd1,
    input wire [CNT_W-1:0] wrote0,
    input wire [CNT_W-1:0] wrote1,
    input wire [      1:0] quarter1,
    input wire [      1:0] quarter2
);

  wire [ 2*TC_W-1:0] half_cmd = {cmd1, cmd0};
  wire [2*CNT_W-1:0] half_wrote = {wrote1, wrote0};
  wire [        3:0] quarter = {quarter2, quarter1};  // s2, s1

endmodule

bind prs_lut_ctrl prs_lut_ctrl_view #(
    .TC_W (TC_W),
    .CNT_W(CNT_W)
) u_view (
    .cmd0    (half_cmd[0]),
    .cmd1    (half_cmd[1]),
    .wrote0  (half_wrote[0]),
    .wrote1  (half_wrote[1]),
    .quarter1(info_q[1][F_QUARTER+:QUARTER_W]),
    .quarter2(info_q[2][F_QUARTER+:QUARTER_W])
);
