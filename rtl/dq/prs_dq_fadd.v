// Sum of two internal floats rounded to 24 significant bits, with its exact rounding error.
module prs_dq_fadd (
    clk,
    a,
    b,
    sum,
    err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;

  // PORTS
  input wire clk;
  input wire [FP_W-1:0] a;
  input wire [FP_W-1:0] b;
  output wire [FP_W-1:0] sum;
  output wire [FP_W-1:0] err;

  localparam integer GUARD_W = 26;  // alignment window below the larger operand
  localparam integer WIN_W = SIG_W + GUARD_W + 1;  // 51, with the carry bit
  localparam integer REM_W = GUARD_W + 1;  // bits below the kept significand
  localparam integer LZ_W = 6;
  localparam [EXP_W-1:0] FAR_DIST = GUARD_W[EXP_W-1:0];

  // STAGE 1: ORDER AND ALIGN
  wire a_zero = (a[SIG_W-1:0] == {SIG_W{1'b0}});
  wire b_zero = (b[SIG_W-1:0] == {SIG_W{1'b0}});
  wire [EXP_W+SIG_W:0] a_key = {~a_zero, ~a[35], a[34:24], a[SIG_W-1:0]};
  wire [EXP_W+SIG_W:0] b_key = {~b_zero, ~b[35], b[34:24], b[SIG_W-1:0]};
  wire a_larger = (a_key >= b_key);
  wire [FP_W-1:0] larger = a_larger ? a : b;
  wire [FP_W-1:0] smaller = a_larger ? b : a;
  wire smaller_zero = a_larger ? b_zero : a_zero;
  wire [EXP_W-1:0] distance = larger[SIG_W+:EXP_W] - smaller[SIG_W+:EXP_W];
  wire far_apart = smaller_zero | (distance >= FAR_DIST);
  wire [WIN_W-2:0] smaller_aligned = {smaller[SIG_W-1:0], {GUARD_W{1'b0}}} >> distance[4:0];

  reg [FP_W-1:0] larger_s1;
  reg [FP_W-1:0] smaller_s1;
  reg [WIN_W-2:0] smaller_win_s1;
  reg far_s1;
  reg smaller_zero_s1;
  reg both_neg_s1;

  always @(posedge clk) begin
    larger_s1 <= larger;
    smaller_s1 <= smaller;
    smaller_win_s1 <= smaller_aligned;
    far_s1 <= far_apart;
    smaller_zero_s1 <= smaller_zero;
    both_neg_s1 <= a[FP_W-1] & b[FP_W-1];
  end

  // STAGE 2: EXACT SUM
  wire [WIN_W-1:0] larger_win = {1'b0, larger_s1[SIG_W-1:0], {GUARD_W{1'b0}}};
  wire subtract = larger_s1[FP_W-1] ^ smaller_s1[FP_W-1];

  reg [WIN_W-1:0] total_s2;
  reg [FP_W-1:0] larger_s2;
  reg [FP_W-1:0] smaller_s2;
  reg far_s2;
  reg smaller_zero_s2;
  reg both_neg_s2;

  always @(posedge clk) begin
    total_s2 <= subtract ? (larger_win - {1'b0, smaller_win_s1}) : (larger_win + {1'b0, smaller_win_s1});
    larger_s2 <= larger_s1;
    smaller_s2 <= smaller_s1;
    far_s2 <= far_s1;
    smaller_zero_s2 <= smaller_zero_s1;
    both_neg_s2 <= both_neg_s1;
  end

  // STAGE 3: NORMALIZE
  reg [LZ_W-1:0] lead;
  integer i;
  always @(*) begin
    lead = WIN_W[LZ_W-1:0];
    for (i = 0; i < WIN_W; i = i + 1) begin
      if (total_s2[i]) begin
        lead = WIN_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
  end

  reg [WIN_W-1:0] norm_s3;
  reg [EXP_W-1:0] exp_s3;
  reg [FP_W-1:0] larger_s3;
  reg [FP_W-1:0] smaller_s3;
  reg far_s3;
  reg smaller_zero_s3;
  reg both_neg_s3;

  always @(posedge clk) begin
    norm_s3 <= total_s2 << lead;
    exp_s3 <= larger_s2[SIG_W+:EXP_W] + 1'b1 - {{(EXP_W - LZ_W) {1'b0}}, lead};
    larger_s3 <= larger_s2;
    smaller_s3 <= smaller_s2;
    far_s3 <= far_s2;
    smaller_zero_s3 <= smaller_zero_s2;
    both_neg_s3 <= both_neg_s2;
  end

  // STAGE 4: ROUND
  wire [SIG_W-1:0] kept = norm_s3[WIN_W-1:WIN_W-SIG_W];
  wire [REM_W-1:0] rem = norm_s3[REM_W-1:0];
  wire increment = rem[REM_W-1] & ((|rem[REM_W-2:0]) | kept[0]);
  wire [SIG_W:0] rounded = {1'b0, kept} + {{SIG_W{1'b0}}, increment};
  wire [REM_W-1:0] err_mag = increment ? ({REM_W{1'b0}} - rem) : rem;
  wire near_zero = ~norm_s3[WIN_W-1];

  reg [FP_W-1:0] sum_s4;
  reg [REM_W-1:0] err_mag_s4;
  reg err_sign_s4;
  reg [EXP_W-1:0] err_exp_s4;
  reg [FP_W-1:0] far_err_s4;
  reg far_s4;

  always @(posedge clk) begin
    if (far_s3) begin
      if (larger_s3[SIG_W-1:0] == {SIG_W{1'b0}}) begin
        sum_s4 <= {both_neg_s3, {EXP_W{1'b0}}, {SIG_W{1'b0}}};
      end else begin
        sum_s4 <= larger_s3;
      end
    end else if (near_zero) begin
      sum_s4 <= {(EXP_W + SIG_W + 1) {1'b0}};
    end else if (rounded[SIG_W]) begin
      sum_s4 <= {larger_s3[FP_W-1], exp_s3 + 1'b1, 1'b1, {(SIG_W - 1) {1'b0}}};
    end else begin
      sum_s4 <= {larger_s3[FP_W-1], exp_s3, rounded[SIG_W-1:0]};
    end
    err_mag_s4 <= near_zero ? {REM_W{1'b0}} : err_mag;
    err_sign_s4 <= larger_s3[FP_W-1] ^ increment;
    err_exp_s4 <= exp_s3 - SIG_W[EXP_W-1:0];
    far_err_s4 <= smaller_zero_s3 ? {(EXP_W + SIG_W + 1) {1'b0}} : smaller_s3;
    far_s4 <= far_s3;
  end

  // STAGE 5: NORMALIZE ERROR
  // The error of a round-to-nearest sum always fits 24 bits, so the low
  // bits dropped by the shift below are zero.
  reg [LZ_W-1:0] err_lead;
  integer j;
  always @(*) begin
    err_lead = REM_W[LZ_W-1:0];
    for (j = 0; j < REM_W; j = j + 1) begin
      if (err_mag_s4[j]) begin
        err_lead = REM_W[LZ_W-1:0] - 1'b1 - j[LZ_W-1:0];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W-1:0] err_norm = err_mag_s4 << err_lead;  // low bits are zero
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ FP_W-1:0] sum_s5;
  reg  [ FP_W-1:0] err_s5;

  always @(posedge clk) begin
    sum_s5 <= sum_s4;
    if (far_s4) begin
      err_s5 <= far_err_s4;
    end else if (err_mag_s4 == {REM_W{1'b0}}) begin
      err_s5 <= {(EXP_W + SIG_W + 1) {1'b0}};
    end else begin
      err_s5 <= {
        err_sign_s4, err_exp_s4 - {{(EXP_W - LZ_W) {1'b0}}, err_lead}, err_norm[REM_W-1:REM_W-SIG_W]
      };
    end
  end

  assign sum = sum_s5;
  assign err = err_s5;

endmodule
