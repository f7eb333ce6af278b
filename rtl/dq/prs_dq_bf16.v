// Round an internal float to BF16, with gradual underflow and overflow to infinity.
module prs_dq_bf16 (
    clk,
    value,
    bf16
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = PRS_DQ_SIG_W;
  localparam integer EXP_W = PRS_DQ_EXP_W;
  localparam integer FP_W = PRS_DQ_FP_W;

  // PORTS
  input wire clk;
  input wire [FP_W-1:0] value;
  output wire [PRS_DQ_BF16_W-1:0] bf16;

  localparam [EXP_W-1:0] BF16_BIAS = 12'd127;
  localparam [EXP_W-1:0] EXP_MAX = 12'd255;
  localparam [EXP_W-1:0] SUBNORMAL_SHIFT = 12'd17;
  localparam [EXP_W-1:0] FLUSH_LIMIT = 12'hff8;  // biased exponent -8, below half the quantum
  localparam [4:0] NORMAL_SHIFT = 5'd16;
  localparam [15:0] INF_BITS = 16'h7f80;

  // STAGE 1: ALIGN TO THE BF16 QUANTUM
  wire [EXP_W-1:0] biased = value[SIG_W+:EXP_W] + BF16_BIAS;
  wire zero = (value[SIG_W-1:0] == {SIG_W{1'b0}});
  wire normal = ~biased[EXP_W-1] & (biased != {EXP_W{1'b0}});
  wire overflow = normal & (biased >= EXP_MAX);
  wire flush = biased[EXP_W-1] & ($signed(biased) < $signed(FLUSH_LIMIT));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXP_W-1:0] sub_shift = SUBNORMAL_SHIFT - biased;  // below 32 unless flushed
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] shift = normal ? NORMAL_SHIFT : (flush ? 5'd31 : sub_shift[4:0]);
  wire [2*SIG_W-1:0] aligned = {value[SIG_W-1:0], {SIG_W{1'b0}}} >> shift;

  reg [7:0] kept_s1;
  reg round_s1;
  reg sticky_s1;
  reg [7:0] field_s1;
  reg normal_s1;
  reg overflow_s1;
  reg zero_s1;
  reg sign_s1;

  always @(posedge clk) begin
    kept_s1 <= aligned[SIG_W+7:SIG_W];
    round_s1 <= aligned[SIG_W-1];
    sticky_s1 <= |aligned[SIG_W-2:0];
    field_s1 <= biased[7:0];
    normal_s1 <= normal;
    overflow_s1 <= overflow;
    zero_s1 <= zero;
    sign_s1 <= value[FP_W-1];
  end

  // STAGE 2: ROUND
  wire increment = round_s1 & (sticky_s1 | kept_s1[0]);
  wire [8:0] rounded = {1'b0, kept_s1} + {8'd0, increment};
  wire carry = normal_s1 & rounded[8];
  wire [8:0] field_next = {1'b0, field_s1} + {8'd0, carry};

  reg [15:0] bf16_s2;

  always @(posedge clk) begin
    if (zero_s1) begin
      bf16_s2 <= {sign_s1, 15'd0};
    end else if (overflow_s1 | (normal_s1 & (field_next[8] | (field_next[7:0] == 8'hff)))) begin
      bf16_s2 <= {sign_s1, INF_BITS[14:0]};
    end else if (normal_s1) begin
      bf16_s2 <= {sign_s1, field_next[7:0], rounded[6:0]};
    end else begin
      bf16_s2 <= {sign_s1, 7'd0, rounded[7:0]};
    end
  end

  assign bf16 = bf16_s2;

endmodule
