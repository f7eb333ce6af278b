// Fixed-point sum of three integer terms and one correction: two carry-save layers, then one carry-propagate add.
module prs_lut_fix_add #(
    parameter integer TERM_W = 17,
    parameter integer ACC_W  = 40,
    parameter integer FRAC_W = 9
) (
    input  wire [TERM_W-1:0] term_0,
    input  wire [TERM_W-1:0] term_1,
    input  wire [TERM_W-1:0] term_2,
    input  wire [ ACC_W-1:0] correction,
    output wire [ ACC_W-1:0] sum
);

  localparam integer HIGH_W = ACC_W - FRAC_W;

  // OPERANDS
  // The terms are integers, so the fraction bits of the sum are the
  // correction's own and only the integer bits are added.
  wire [HIGH_W-1:0] op_a = {{(HIGH_W - TERM_W) {term_0[TERM_W-1]}}, term_0};
  wire [HIGH_W-1:0] op_b = {{(HIGH_W - TERM_W) {term_1[TERM_W-1]}}, term_1};
  wire [HIGH_W-1:0] op_c = {{(HIGH_W - TERM_W) {term_2[TERM_W-1]}}, term_2};
  wire [HIGH_W-1:0] op_d = correction[ACC_W-1:FRAC_W];

  // CARRY-SAVE LAYERS
  // Carries out of the top bit are dropped, since the sum wraps the same way.
  wire [HIGH_W-1:0] sum_1 = op_a ^ op_b ^ op_c;
  wire [HIGH_W-1:0] carry_1 = {
    (op_a[HIGH_W-2:0] & op_b[HIGH_W-2:0]) | (op_a[HIGH_W-2:0] & op_c[HIGH_W-2:0])
        | (op_b[HIGH_W-2:0] & op_c[HIGH_W-2:0]),
    1'b0
  };
  wire [HIGH_W-1:0] sum_2 = sum_1 ^ carry_1 ^ op_d;
  wire [HIGH_W-1:0] carry_2 = {
    (sum_1[HIGH_W-2:0] & carry_1[HIGH_W-2:0]) | (sum_1[HIGH_W-2:0] & op_d[HIGH_W-2:0])
        | (carry_1[HIGH_W-2:0] & op_d[HIGH_W-2:0]),
    1'b0
  };

  // CARRY-PROPAGATE
  wire [HIGH_W-1:0] high = sum_2 + carry_2;

  assign sum = {high, correction[FRAC_W-1:0]};

endmodule
