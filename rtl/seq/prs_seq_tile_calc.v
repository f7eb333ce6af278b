// Lane rows and part lengths of one tile, two pipeline stages.
module prs_seq_tile_calc (
    input wire clk,
    input wire en,

    // TILE SHAPE
    input wire [8:0] rows,
    input wire [8:0] kw,
    input wire [1:0] pack,
    input wire [1:0] smode,
    input wire       affine,
    input wire       residuals,
    input wire       job_first,
    input wire       rb_last,

    // FIELDS, TWO ENABLED CYCLES LATER
    output reg [6:0] groups,
    output reg       packed_tile,
    output reg [8:0] lrows,
    output reg [4:0] ms_beats,
    output reg [3:0] mo_beats,
    output reg [5:0] mr_beats,
    output reg [8:0] wt_beats
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // RECIPROCALS
  // floor(z / d) = (z * M) >> S for every z the tile can produce, so no
  // divider is built. The bound checker confirms each pair over its whole
  // range at time zero.
  localparam [9:0] RECIP3_M = 10'd683;  // z <= 770, shift 11
  localparam [8:0] RECIP7_M = 9'd293;  // z <= 262, shift 11
  localparam [10:0] RECIP5_M = 11'd1639;  // z <= 1540, shift 13

  // STAGE 1: GROUPS AND PRODUCTS
  // Rounding offsets and reciprocal products keep only their quotient bits.
  // verilator lint_off UNUSEDSIGNAL
  wire [ 9:0] kw_plus3 = {1'b0, kw} + 10'd3;
  wire [ 9:0] kw_plus127 = {1'b0, kw} + 10'd127;
  wire [ 6:0] groups_c = kw_plus3[8:2];
  wire [ 1:0] scale_groups_c = kw_plus127[8:7];

  wire [ 9:0] rows_plus2 = {1'b0, rows} + 10'd2;
  wire [ 9:0] rows_plus6 = {1'b0, rows} + 10'd6;
  wire [19:0] rows_third_p = rows_plus2 * RECIP3_M;
  wire [18:0] rows_seventh_p = rows_plus6 * RECIP7_M;
  // verilator lint_on UNUSEDSIGNAL

  reg  [14:0] row_groups_s1;  // rows * G
  reg  [ 9:0] row_scales_s1;  // rows * C
  reg  [ 8:0] rows_s1;
  reg  [ 6:0] groups_s1;
  reg         packed_s1;
  reg  [ 7:0] rows_third_s1;
  reg  [ 5:0] rows_seventh_s1;
  reg  [ 1:0] pack_s1;
  reg  [ 1:0] smode_s1;
  reg         affine_s1;
  reg         residuals_s1;
  reg         job_first_s1;
  reg         rb_last_s1;

  always @(posedge clk) begin
    if (en) begin
      row_groups_s1   <= rows * groups_c;
      row_scales_s1   <= {1'b0, rows} * {8'd0, scale_groups_c};
      rows_s1         <= rows;
      groups_s1       <= groups_c;
      packed_s1       <= (groups_c <= PRS_THIRD_GROUPS[6:0]);
      rows_third_s1   <= rows_third_p[18:11];
      rows_seventh_s1 <= rows_seventh_p[16:11];
      pack_s1         <= pack;
      smode_s1        <= smode;
      affine_s1       <= affine;
      residuals_s1    <= residuals;
      job_first_s1    <= job_first;
      rb_last_s1      <= rb_last;
    end
  end

  // STAGE 2: BEATS
  // GPB is 64, 80 or 96, so a beat count is a shift by 6, or a shift by 4
  // or 5 followed by a reciprocal of 5 or 3.
  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] rg_plus63 = {1'b0, row_groups_s1} + 16'd63;
  wire [15:0] rg_plus15 = {1'b0, row_groups_s1} + 16'd15;
  wire [15:0] rg_plus31 = {1'b0, row_groups_s1} + 16'd31;
  wire [10:0] rg_sixteenths = rg_plus15[14:4];  // ceil(rows * G / 16)
  wire [ 9:0] rg_thirtyseconds = rg_plus31[14:5];  // ceil(rows * G / 32)
  wire [10:0] fifth_z = rg_sixteenths + 11'd4;
  wire [ 9:0] third_z = rg_thirtyseconds + 10'd2;
  wire [21:0] fifth_p = fifth_z * RECIP5_M;
  wire [19:0] third_p = third_z * RECIP3_M;
  // verilator lint_on UNUSEDSIGNAL

  reg  [ 8:0] wt_c;
  always @(*) begin
    case (pack_s1)
      PRS_PACK_5T:   wt_c = fifth_p[21:13];
      PRS_PACK_3OF4: wt_c = third_p[19:11];
      default:       wt_c = rg_plus63[14:6];
    endcase
  end

  // Scale entries of the tile, and their beats of 32 scales and 64 offsets.
  reg [9:0] entries_c;
  always @(*) begin
    case (smode_s1)
      PRS_SCALE_TENSOR: entries_c = {9'd0, job_first_s1};
      PRS_SCALE_ROW:    entries_c = rb_last_s1 ? {1'b0, rows_s1} : 10'd0;
      default:          entries_c = row_scales_s1;
    endcase
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [10:0] entries_plus31 = {1'b0, entries_c} + 11'd31;
  wire [10:0] entries_plus63 = {1'b0, entries_c} + 11'd63;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      groups   <= groups_s1;
      packed_tile   <= packed_s1;
      lrows    <= packed_s1 ? {1'b0, rows_third_s1} : rows_s1;
      ms_beats <= entries_plus31[9:5];
      mo_beats <= affine_s1 ? entries_plus63[9:6] : 4'd0;
      mr_beats <= residuals_s1 ? rows_seventh_s1 : 6'd0;
      wt_beats <= wt_c;
    end
  end

endmodule
