// Group sum plus an exact product, rounded to the group sum's 61 significant bits.
module prs_dq_wadd #(
    parameter integer TERM_SIG_W = 48
) (
    clk,
    sum_in,
    term,
    sum_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer SIG_W = PRS_DQ_SUM_SIG_W;
  localparam integer SUM_W = PRS_DQ_SUM_W;
  localparam integer TERM_W = 1 + EXP_W + TERM_SIG_W;

  // PORTS
  input wire clk;
  input wire [SUM_W-1:0] sum_in;
  input wire [TERM_W-1:0] term;
  output wire [SUM_W-1:0] sum_out;

  localparam integer GUARD_W = 3;  // guard, round and sticky below the kept bits
  localparam integer WIN_W = 1 + SIG_W + GUARD_W;  // 65, with the carry bit
  localparam integer LOW_W = 33;  // the add is split after this bit
  localparam integer HIGH_W = WIN_W - LOW_W;
  localparam integer CMP_W = 30;  // the significand compare is split after this bit
  localparam integer SHIFT_W = 7;
  localparam integer LZ_W = 7;
  localparam [SHIFT_W-1:0] FAR_SHIFT = 7'd64;  // every bit of the smaller operand is sticky

  // STAGE 1: EXPONENT DIFFERENCES AND SIGNIFICAND COMPARE
  wire [SIG_W-1:0] a_sig = sum_in[SIG_W-1:0];
  wire [SIG_W-1:0] t_sig = {term[TERM_SIG_W-1:0], {(SIG_W - TERM_SIG_W) {1'b0}}};
  wire [EXP_W:0] a_exp = {sum_in[SUM_W-2], sum_in[SIG_W+:EXP_W]};
  wire [EXP_W:0] t_exp = {term[TERM_W-2], term[TERM_SIG_W+:EXP_W]};

  reg [SIG_W-1:0] a_sig_s1;
  reg [SIG_W-1:0] t_sig_s1;
  reg [EXP_W-1:0] a_exp_s1;
  reg [EXP_W-1:0] t_exp_s1;
  reg a_sign_s1;
  reg t_sign_s1;
  reg [EXP_W:0] a_ahead_s1;  // exponent of the sum minus that of the term
  reg [EXP_W:0] t_ahead_s1;
  reg high_greater_s1;
  reg high_equal_s1;
  reg low_at_least_s1;

  always @(posedge clk) begin
    a_sig_s1 <= a_sig;
    t_sig_s1 <= t_sig;
    a_exp_s1 <= a_exp[EXP_W-1:0];
    t_exp_s1 <= t_exp[EXP_W-1:0];
    a_sign_s1 <= sum_in[SUM_W-1];
    t_sign_s1 <= term[TERM_W-1];
    a_ahead_s1 <= a_exp - t_exp;
    t_ahead_s1 <= t_exp - a_exp;
    high_greater_s1 <= (a_sig[SIG_W-1:CMP_W] > t_sig[SIG_W-1:CMP_W]);
    high_equal_s1 <= (a_sig[SIG_W-1:CMP_W] == t_sig[SIG_W-1:CMP_W]);
    low_at_least_s1 <= (a_sig[CMP_W-1:0] >= t_sig[CMP_W-1:0]);
  end

  // STAGE 2: ORDER BY MAGNITUDE
  // A zero is never the larger operand, and beside a zero the distance is
  // meaningless, so it may come out negative and is taken as far.
  wire a_nonzero = a_sig_s1[SIG_W-1];
  wire t_nonzero = t_sig_s1[SIG_W-1];
  wire exp_equal = (a_ahead_s1 == {(EXP_W + 1) {1'b0}});
  wire a_exp_ahead = ~a_ahead_s1[EXP_W] & ~exp_equal;
  wire a_sig_at_least = high_greater_s1 | (high_equal_s1 & low_at_least_s1);
  wire a_larger = a_nonzero & (~t_nonzero | a_exp_ahead | (exp_equal & a_sig_at_least));
  wire [EXP_W:0] distance = a_larger ? a_ahead_s1 : t_ahead_s1;
  wire far = |distance[EXP_W:SHIFT_W-1];

  reg [SIG_W-1:0] larger_sig_s2;
  reg [SIG_W-1:0] smaller_sig_s2;
  reg [SHIFT_W-1:0] shift_s2;
  reg [EXP_W-1:0] exp_s2;
  reg sign_s2;
  reg subtract_s2;
  reg zero_sign_s2;

  always @(posedge clk) begin
    larger_sig_s2 <= a_larger ? a_sig_s1 : t_sig_s1;
    smaller_sig_s2 <= a_larger ? t_sig_s1 : a_sig_s1;
    shift_s2 <= far ? FAR_SHIFT : {1'b0, distance[SHIFT_W-2:0]};
    exp_s2 <= a_larger ? a_exp_s1 : t_exp_s1;
    sign_s2 <= a_larger ? a_sign_s1 : t_sign_s1;
    subtract_s2 <= a_sign_s1 ^ t_sign_s1;
    zero_sign_s2 <= ~a_nonzero & ~t_nonzero & a_sign_s1 & t_sign_s1;
  end

  // STAGE 3: ALIGN
  // Bits of the smaller operand that fall below the window are ORed into its
  // lowest bit. After a subtraction the result is renormalized by at most
  // one place whenever such bits exist, so the rounding still sees a round
  // bit above the sticky bit.
  wire [SIG_W+GUARD_W-1:0] aligned = {smaller_sig_s2, {GUARD_W{1'b0}}} >> shift_s2;

  reg [SIG_W-1:0] lost;
  integer b;
  always @(*) begin
    for (b = 0; b < SIG_W; b = b + 1) begin
      lost[b] = smaller_sig_s2[b] & (shift_s2 > b[SHIFT_W-1:0] + GUARD_W[SHIFT_W-1:0]);
    end
  end

  wire sticky = aligned[0] | (|lost);
  wire [WIN_W-1:0] smaller_win = {1'b0, aligned[SIG_W+GUARD_W-1:1], sticky};

  reg [WIN_W-1:0] larger_win_s3;
  reg [WIN_W-1:0] smaller_op_s3;
  reg [EXP_W-1:0] exp_s3;
  reg sign_s3;
  reg subtract_s3;
  reg zero_sign_s3;

  always @(posedge clk) begin
    larger_win_s3 <= {1'b0, larger_sig_s2, {GUARD_W{1'b0}}};
    smaller_op_s3 <= subtract_s2 ? ~smaller_win : smaller_win;
    exp_s3 <= exp_s2;
    sign_s3 <= sign_s2;
    subtract_s3 <= subtract_s2;
    zero_sign_s3 <= zero_sign_s2;
  end

  // STAGE 4: EXACT SUM, LOW PART
  // A subtraction adds the complement with a carry in, and the larger
  // operand never borrows, so the carry out of the top bit is dropped.
  wire [LOW_W:0] low_sum = {1'b0, larger_win_s3[LOW_W-1:0]} + {1'b0, smaller_op_s3[LOW_W-1:0]} +
      {{LOW_W{1'b0}}, subtract_s3};

  reg [LOW_W-1:0] low_s4;
  reg carry_s4;
  reg [HIGH_W-1:0] larger_high_s4;
  reg [HIGH_W-1:0] smaller_high_s4;
  reg [EXP_W-1:0] exp_s4;
  reg sign_s4;
  reg zero_sign_s4;

  always @(posedge clk) begin
    low_s4 <= low_sum[LOW_W-1:0];
    carry_s4 <= low_sum[LOW_W];
    larger_high_s4 <= larger_win_s3[WIN_W-1:LOW_W];
    smaller_high_s4 <= smaller_op_s3[WIN_W-1:LOW_W];
    exp_s4 <= exp_s3;
    sign_s4 <= sign_s3;
    zero_sign_s4 <= zero_sign_s3;
  end

  // STAGE 5: EXACT SUM, HIGH PART
  wire [HIGH_W-1:0] high_sum = larger_high_s4 + smaller_high_s4 + {{(HIGH_W - 1) {1'b0}}, carry_s4};

  reg [WIN_W-1:0] total_s5;
  reg [EXP_W-1:0] exp_s5;
  reg sign_s5;
  reg zero_sign_s5;

  always @(posedge clk) begin
    total_s5 <= {high_sum, low_s4};
    exp_s5 <= exp_s4;
    sign_s5 <= sign_s4;
    zero_sign_s5 <= zero_sign_s4;
  end

  // STAGE 6: LEADING ZEROS
  reg [LZ_W-1:0] lead;
  integer i;
  always @(*) begin
    lead = WIN_W[LZ_W-1:0];
    for (i = 0; i < WIN_W; i = i + 1) begin
      if (total_s5[i]) begin
        lead = WIN_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
  end

  reg [WIN_W-1:0] total_s6;
  reg [LZ_W-1:0] lead_s6;
  reg [EXP_W-1:0] exp_s6;
  reg sign_s6;
  reg zero_sign_s6;

  always @(posedge clk) begin
    total_s6 <= total_s5;
    lead_s6 <= lead;
    exp_s6 <= exp_s5;
    sign_s6 <= sign_s5;
    zero_sign_s6 <= zero_sign_s5;
  end

  // STAGE 7: NORMALIZE
  reg [WIN_W-1:0] norm_s7;
  reg [EXP_W-1:0] exp_s7;
  reg sign_s7;
  reg zero_s7;
  reg zero_sign_s7;

  always @(posedge clk) begin
    norm_s7 <= total_s6 << lead_s6;
    exp_s7 <= exp_s6 + 1'b1 - {{(EXP_W - LZ_W) {1'b0}}, lead_s6};
    sign_s7 <= sign_s6;
    zero_s7 <= (lead_s6 == WIN_W[LZ_W-1:0]);
    zero_sign_s7 <= zero_sign_s6;
  end

  // STAGE 8: ROUND
  wire [SIG_W-1:0] kept = norm_s7[WIN_W-1:GUARD_W+1];
  wire round_bit = norm_s7[GUARD_W];
  wire rest = |norm_s7[GUARD_W-1:0];
  wire increment = round_bit & (rest | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};

  reg [SUM_W-1:0] sum_s8;

  always @(posedge clk) begin
    if (zero_s7) begin
      sum_s8 <= {zero_sign_s7, {EXP_W{1'b0}}, {SIG_W{1'b0}}};
    end else if (rounded[SIG_W]) begin
      sum_s8 <= {sign_s7, exp_s7 + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      sum_s8 <= {sign_s7, exp_s7, rounded[SIG_W-1:0]};
    end
  end

  assign sum_out = sum_s8;

endmodule
