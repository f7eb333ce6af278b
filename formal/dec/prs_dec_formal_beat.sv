// Legal weight beat of the decoder harness: zero trits but for two tagged groups.
module prs_dec_formal_beat (
    input  wire         weight,
    input  wire [  1:0] pack,
    input  wire         has1,
    input  wire [  6:0] index1,
    input  wire         has2,
    input  wire [  6:0] index2,
    output wire [511:0] data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Two-bit: byte q is group q, trit code 01 is zero.
  reg [PRS_BEAT_W-1:0] beat_2bit;
  // Five-trit: trit k of byte q is trit 5q + k of the beat, digit one is zero.
  reg [PRS_BEAT_W-1:0] beat_5t;
  // Three-of-four: code 0 has its zero in the first trit.
  reg [PRS_BEAT_W-1:0] beat_3of4;
  integer q;
  integer k;
  integer g;
  reg [7:0] byte_value;
  reg [7:0] power;

  always @(*) begin
    for (q = 0; q < PRS_BEAT_BYTES; q = q + 1) begin
      beat_2bit[8*q+:8] = (has1 && index1 == q) ? 8'h56 : (has2 && index2 == q) ? 8'h54 : 8'h55;
      byte_value = 8'd121;
      power = 8'd1;
      for (k = 0; k < 5; k = k + 1) begin
        if (((5 * q + k) % 4) == 0) begin
          if (has1 && index1 == (5 * q + k) / 4) begin
            byte_value = byte_value + power;
          end else if (has2 && index2 == (5 * q + k) / 4) begin
            byte_value = byte_value - power;
          end
        end
        power = power * 8'd3;
      end
      beat_5t[8*q+:8] = byte_value;
    end
    beat_3of4 = {PRS_BEAT_W{1'b0}};
    for (g = 0; g < PRS_GPB_3OF4; g = g + 1) begin
      beat_3of4[64*(g/12)+5*(g%12)+:5] = (has1 && index1 == g) ? 5'b00001 :
                                          (has2 && index2 == g) ? 5'b00101 : 5'b00000;
    end
  end

  assign data = !weight ? {PRS_BEAT_W{1'b0}} : (pack == PRS_PACK_2BIT) ? beat_2bit :
                (pack == PRS_PACK_5T) ? beat_5t : beat_3of4;

endmodule
