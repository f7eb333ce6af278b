// Weight beat decode into groups of four engine trits.
module prs_dec_unpack (
    beat,
    pack,
    group_valid,
    groups,
    bad_byte
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [PRS_BEAT_W-1:0] beat;
  input wire [1:0] pack;
  // Three-of-four has no illegal code, so only groups that start a checked code are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PRS_SLICE_GROUPS-1:0] group_valid;  // groups ahead of the part end
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [PRS_LROW_W-1:0] groups;
  output reg [PRS_BEAT_BYTES-1:0] bad_byte;

  localparam integer TRITS_5T = PRS_GPB_5T * 4;

  wire [PRS_LROW_W-1:0] groups_2bit;
  wire [PRS_LROW_W-1:0] groups_5t;
  wire [PRS_LROW_W-1:0] groups_3of4;
  wire [PRS_BEAT_BYTES-1:0] bad_2bit;
  wire [PRS_BEAT_BYTES-1:0] bad_5t;

  genvar p;
  genvar j;
  genvar q;

  // TWO-BIT
  // Stream code c maps to trit c - 1: 00 to -1, 01 to 0, 10 to +1.
  generate
    for (p = 0; p < PRS_GPB_2BIT; p = p + 1) begin : g_2bit
      wire [3:0] illegal;
      for (j = 0; j < 4; j = j + 1) begin : g_trit
        wire [1:0] code = beat[8*p+2*j+:2];
        assign groups_2bit[8*p+2*j+:2] = (code == 2'b00) ? PRS_TRIT_NEG :
                                         (code == 2'b10) ? PRS_TRIT_POS : PRS_TRIT_ZERO;
        assign illegal[j] = (code == 2'b11);
      end
      assign bad_2bit[p] = group_valid[p] && (|illegal);
    end
    assign groups_2bit[PRS_LROW_W-1:PRS_GPB_2BIT*PRS_GROUP_W] = {
      (PRS_SLICE_GROUPS - PRS_GPB_2BIT) * PRS_GROUP_W{1'b0}
    };
  endgenerate

  // FIVE-TRIT
  wire [TRITS_5T*2-1:0] trits_5t;

  generate
    for (q = 0; q < PRS_BEAT_BYTES; q = q + 1) begin : g_5t
      wire illegal;

      prs_dec_5t_table u_table (
          .code   (beat[8*q+:8]),
          .trits  (trits_5t[10*q+:10]),
          .illegal(illegal)
      );

      // A byte is checked when its first trit belongs to a group ahead of the part end.
      assign bad_5t[q] = illegal && group_valid[(5*q)/4];
    end
    assign groups_5t[PRS_GPB_5T*PRS_GROUP_W-1:0] = trits_5t;
    assign groups_5t[PRS_LROW_W-1:PRS_GPB_5T*PRS_GROUP_W] = {
      (PRS_SLICE_GROUPS - PRS_GPB_5T) * PRS_GROUP_W{1'b0}
    };
  endgenerate

  // THREE-OF-FOUR
  // Code bits 1:0 place the zero, and bit 2 + m signs the m-th nonzero trit.
  generate
    for (p = 0; p < PRS_GPB_3OF4; p = p + 1) begin : g_3of4
      wire [4:0] code = beat[64*(p/12)+5*(p%12)+:5];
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
      PRS_PACK_2BIT: begin
        groups   = groups_2bit;
        bad_byte = bad_2bit;
      end
      PRS_PACK_5T: begin
        groups   = groups_5t;
        bad_byte = bad_5t;
      end
      default: begin
        groups   = groups_3of4;
        bad_byte = {PRS_BEAT_BYTES{1'b0}};
      end
    endcase
  end

endmodule
