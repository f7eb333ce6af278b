// Sub-beat decode into groups of four engine trits.
module prs_dec_unpack #(
    parameter integer LANES = 96
) (
    sub_beat,
    pack,
    groups
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUBS = PRS_SLICE_GROUPS / LANES;
  localparam integer SUB_W = PRS_BEAT_W / SUBS;
  localparam integer SUB_BYTES = SUB_W / 8;
  localparam integer GROUPS_2BIT = PRS_GPB_2BIT / SUBS;
  localparam integer GROUPS_5T = PRS_GPB_5T / SUBS;
  localparam integer WORDS = SUB_W / 64;
  localparam integer OUT_W = LANES * PRS_GROUP_W;

  // Bits 63:60 of each three-of-four word are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SUB_W-1:0] sub_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] pack;
  output reg [OUT_W-1:0] groups;

  wire [OUT_W-1:0] groups_2bit;
  wire [OUT_W-1:0] groups_5t;
  wire [OUT_W-1:0] groups_3of4;

  genvar p;
  genvar j;
  genvar q;

  // TWO-BIT
  // Stream code c maps to trit c - 1: 00 to -1, 01 to 0, 10 to +1. Code 11
  // is illegal, is caught by the beat check and decodes to zero here.
  generate
    for (p = 0; p < GROUPS_2BIT; p = p + 1) begin : g_2bit
      for (j = 0; j < 4; j = j + 1) begin : g_trit
        wire [1:0] code = sub_beat[8*p+2*j+:2];
        assign groups_2bit[8*p+2*j+:2] = (code == 2'b00) ? PRS_TRIT_NEG :
                                         (code == 2'b10) ? PRS_TRIT_POS : PRS_TRIT_ZERO;
      end
    end
    if (GROUPS_2BIT < LANES) begin : g_2bit_pad
      assign groups_2bit[OUT_W-1:GROUPS_2BIT*PRS_GROUP_W] = {(OUT_W - GROUPS_2BIT * PRS_GROUP_W) {1'b0}};
    end
  endgenerate

  // FIVE-TRIT
  generate
    for (q = 0; q < SUB_BYTES; q = q + 1) begin : g_5t
      prs_dec_5t u_digits (
          .code (sub_beat[8*q+:8]),
          .trits(groups_5t[10*q+:10])
      );
    end
    if (GROUPS_5T < LANES) begin : g_5t_pad
      assign groups_5t[OUT_W-1:GROUPS_5T*PRS_GROUP_W] = {(OUT_W - GROUPS_5T * PRS_GROUP_W) {1'b0}};
    end
  endgenerate

  // THREE-OF-FOUR
  // Code bits 1:0 place the zero, and bit 2 + m signs the m-th nonzero trit.
  generate
    for (p = 0; p < 12 * WORDS; p = p + 1) begin : g_3of4
      wire [4:0] code = sub_beat[64*(p/12)+5*(p%12)+:5];
      for (j = 0; j < 4; j = j + 1) begin : g_trit
        wire is_zero = (code[1:0] == j[1:0]);
        wire sign;
        if (j == 0) begin : g_first
          assign sign = code[2];
        end else if (j == 3) begin : g_last
          assign sign = code[4];
        end else begin : g_mid
          wire below_zero = (j[1:0] < code[1:0]);
          assign sign = below_zero ? code[2+j] : code[1+j];
        end
        assign groups_3of4[8*p+2*j+:2] = is_zero ? PRS_TRIT_ZERO : sign ? PRS_TRIT_NEG : PRS_TRIT_POS;
      end
    end
  endgenerate

  // PACKING SELECT
  always @(*) begin
    case (pack)
      PRS_PACK_2BIT: groups = groups_2bit;
      PRS_PACK_5T: groups = groups_5t;
      default: groups = groups_3of4;
    endcase
  end

endmodule
