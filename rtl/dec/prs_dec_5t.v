// Five-trit byte decode by successive steps of powers of three.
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

  // DIGITS FROM THE TOP
  // Each remainder is below the next step's range, so its top bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] digit4 = (code >= 8'd162) ? 2'd2 : (code >= 8'd81) ? 2'd1 : 2'd0;
  wire [7:0] rest4 = code - ((code >= 8'd162) ? 8'd162 : (code >= 8'd81) ? 8'd81 : 8'd0);

  wire [6:0] part3 = rest4[6:0];
  wire [1:0] digit3 = (part3 >= 7'd54) ? 2'd2 : (part3 >= 7'd27) ? 2'd1 : 2'd0;
  wire [6:0] rest3 = part3 - ((part3 >= 7'd54) ? 7'd54 : (part3 >= 7'd27) ? 7'd27 : 7'd0);

  wire [4:0] part2 = rest3[4:0];
  wire [1:0] digit2 = (part2 >= 5'd18) ? 2'd2 : (part2 >= 5'd9) ? 2'd1 : 2'd0;
  wire [4:0] rest2 = part2 - ((part2 >= 5'd18) ? 5'd18 : (part2 >= 5'd9) ? 5'd9 : 5'd0);

  wire [3:0] part1 = rest2[3:0];
  wire [1:0] digit1 = (part1 >= 4'd6) ? 2'd2 : (part1 >= 4'd3) ? 2'd1 : 2'd0;
  wire [3:0] rest1 = part1 - ((part1 >= 4'd6) ? 4'd6 : (part1 >= 4'd3) ? 4'd3 : 4'd0);

  /* verilator lint_on UNUSEDSIGNAL */

  assign trits = {trit(digit4), trit(digit3), trit(digit2), trit(digit1), trit(rest1[1:0])};

endmodule
