// Five-trit byte decode into base-three digits.
module prs_dec_5t (
    code,
    trits
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [7:0] code;  // 0 to 242, the beat check reports the rest
  output wire [9:0] trits;

  // DIGIT TO TRIT
  function automatic [1:0] trit(input [1:0] digit);
    begin
      case (digit)
        2'd0: trit = PRS_TRIT_NEG;
        2'd1: trit = PRS_TRIT_ZERO;
        default: trit = PRS_TRIT_POS;
      endcase
    end
  endfunction

  // UPPER DIGITS
  // The code is compared with the eight multiples of 27 at once, which is
  // shorter than taking the top digits off one after the other.
  // Low bits of 27 * k for k = 8 down to 1
  localparam [39:0] MULTIPLE_LOW = {5'd24, 5'd29, 5'd2, 5'd7, 5'd12, 5'd17, 5'd22, 5'd27};

  wire [7:0] above;
  reg [4:0] base;
  integer m;

  genvar t;
  generate
    for (t = 0; t < 8; t = t + 1) begin : g_above
      assign above[t] = (code >= 8'd27 * (t + 1));
    end
  endgenerate

  always @(*) begin
    base = 5'd0;
    for (m = 0; m < 8; m = m + 1) begin
      if (above[m]) begin
        base = MULTIPLE_LOW[5*m+:5];
      end
    end
  end

  wire digit3_one = (above[0] && !above[1]) || (above[3] && !above[4]) || (above[6] && !above[7]);
  wire digit3_two = (above[1] && !above[2]) || (above[4] && !above[5]) || above[7];
  wire [1:0] digit4 = above[5] ? 2'd2 : above[2] ? 2'd1 : 2'd0;
  wire [1:0] digit3 = digit3_two ? 2'd2 : digit3_one ? 2'd1 : 2'd0;

  // LOWER DIGITS
  // Each remainder is below the next step's range, so only its low bits are formed.
  wire [4:0] part2 = code[4:0] - base;
  wire [1:0] digit2 = (part2 >= 5'd18) ? 2'd2 : (part2 >= 5'd9) ? 2'd1 : 2'd0;
  wire [3:0] part1 = part2[3:0] - ((part2 >= 5'd18) ? 4'd2 : (part2 >= 5'd9) ? 4'd9 : 4'd0);
  wire [1:0] digit1 = (part1 >= 4'd6) ? 2'd2 : (part1 >= 4'd3) ? 2'd1 : 2'd0;
  wire [1:0] digit0 = part1[1:0] - ((part1 >= 4'd6) ? 2'd2 : (part1 >= 4'd3) ? 2'd3 : 2'd0);

  assign trits = {trit(digit4), trit(digit3), trit(digit2), trit(digit1), trit(digit0)};

endmodule
