// Quantization of a group of activation values per cycle to INT8.
module prs_act_quant (
    clk,
    rst_n,
    prs_act_quant_valid_s3,
    prs_act_data_s3,
    prs_act_mask_s3,
    prs_act_slot_s3,
    prs_act_token_s3,
    prs_act_first_s3,
    prs_act_tlast_s3,
    prs_act_absmax,
    prs_act_q_valid_s10,
    prs_act_q_s10,
    prs_act_tsum,
    prs_act_tsum_done,
    prs_act_accept,
    prs_seq_act_slot,
    prs_seq_flush
);

  parameter integer VALUES = 32;  // 32 or 8

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 16;
  localparam integer TOKEN_W = 3;
  localparam integer META_W = TOKEN_W + 3;
  localparam integer SLOT_TOKENS = 2 * PRS_MAX_BATCH;
  localparam integer SIG_W = 24;  // significand of inv
  localparam integer PART_W = SIG_W + 4;  // four bits of x times inv
  localparam integer PROD_W = SIG_W + 8;
  localparam integer SHIFT_W = 4;
  localparam integer Q_W = 8;
  localparam integer TSUM_W = 24;
  localparam integer FOURS = VALUES / 4;
  localparam integer SIXTEENS = (FOURS + 3) / 4;
  localparam integer FOUR_W = 10;  // sum of four q
  localparam integer SIXTEEN_W = 12;  // sum of sixteen q
  localparam [SHIFT_W-1:0] SHIFT_ZERO = 4'd9;  // product below one half
  localparam [Q_W-1:0] Q_MAX = 8'd127;

  input wire clk;
  input wire rst_n;
  input wire prs_act_quant_valid_s3;
  input wire [VALUES*VALUE_W-1:0] prs_act_data_s3;
  input wire [VALUES-1:0] prs_act_mask_s3;
  input wire prs_act_slot_s3;
  input wire [TOKEN_W-1:0] prs_act_token_s3;
  input wire prs_act_first_s3;
  input wire prs_act_tlast_s3;
  input wire [SLOT_TOKENS*VALUE_W-1:0] prs_act_absmax;
  output reg prs_act_q_valid_s10;
  output wire [VALUES*Q_W-1:0] prs_act_q_s10;
  output wire [SLOT_TOKENS*TSUM_W-1:0] prs_act_tsum;
  output reg [SLOT_TOKENS-1:0] prs_act_tsum_done;
  input wire prs_act_accept;
  input wire prs_seq_act_slot;
  input wire prs_seq_flush;

  integer lane;

  // PIPELINE CONTROL
  // Valid moves through every stage. Each stage's registers are one gated
  // register that loads only for a valid group, so they need no enable mux.
  reg [9:4] valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 6'd0;
    end else if (prs_seq_flush) begin
      valid <= 6'd0;
    end else begin
      valid <= {valid[8:4], prs_act_quant_valid_s3};
    end
  end

  // STAGE 4: GROUP
  wire [VALUES*VALUE_W-1:0] prs_act_data_s4;
  wire [VALUES-1:0] prs_act_mask_s4;
  wire [META_W-1:0] prs_act_meta_s4;  // first, tlast, slot, token

  prs_gated_reg #(
      .WIDTH(VALUES * VALUE_W + VALUES + META_W)
  ) u_stage_s4 (
      .clk(clk),
      .load(prs_act_quant_valid_s3),
      .d({
        prs_act_data_s3,
        prs_act_mask_s3,
        prs_act_first_s3,
        prs_act_tlast_s3,
        prs_act_slot_s3,
        prs_act_token_s3
      }),
      .q({prs_act_data_s4, prs_act_mask_s4, prs_act_meta_s4})
  );

  // STAGE 5: TOKEN ABSMAX
  // The first-pass store of this token lands at the end of the cycle before a
  // second-pass beat can reach stage 4, so no bypass is needed.
  wire [VALUES*VALUE_W-1:0] prs_act_data_s5;
  wire [VALUES-1:0] prs_act_mask_s5;
  wire [META_W-1:0] prs_act_meta_s5;
  wire [7:0] prs_act_amax_exp_s5;
  wire [6:0] prs_act_amax_mant_s5;

  wire [VALUE_W-2:0] amax_s4 = prs_act_absmax[prs_act_meta_s4[TOKEN_W:0]*VALUE_W+:VALUE_W-1];

  prs_gated_reg #(
      .WIDTH(VALUES * VALUE_W + VALUES + META_W + VALUE_W - 1)
  ) u_stage_s5 (
      .clk(clk),
      .load(valid[4]),
      .d({prs_act_data_s4, prs_act_mask_s4, prs_act_meta_s4, amax_s4}),
      .q({
        prs_act_data_s5, prs_act_mask_s5, prs_act_meta_s5, prs_act_amax_exp_s5, prs_act_amax_mant_s5
      })
  );

  // STAGE 6: INV AND SHIFTS
  // With x = Mx 2^(ex-134) and inv = S 2^(110-ea-f), the product is
  // Mx S 2^-(24+d) with d = ea - ex + f, where f marks mantissa 127.
  wire [SIG_W-1:0] prs_act_inv_s6;
  wire [VALUES*8-1:0] prs_act_sig_s6;
  wire [VALUES*SHIFT_W-1:0] prs_act_shift_s6;
  wire [VALUES-1:0] prs_act_sat_s6;
  wire [VALUES-1:0] prs_act_sign_s6;
  wire [META_W-1:0] prs_act_meta_s6;

  wire [SIG_W-1:0] inv_sig_s5;
  wire binade_s5 = (prs_act_amax_mant_s5 == 7'h7f);

  reg [VALUES*8-1:0] sig_s5;
  reg [VALUES*SHIFT_W-1:0] shift_s5;
  reg [VALUES-1:0] sat_s5;
  reg [VALUES-1:0] sign_s5;
  reg [9:0] distance_s5;

  prs_act_inv_rom u_inv_rom (
      .prs_act_mant   (prs_act_amax_mant_s5),
      .prs_act_inv_sig(inv_sig_s5)
  );

  always @(*) begin
    for (lane = 0; lane < VALUES; lane = lane + 1) begin
      distance_s5 = {2'b00, prs_act_amax_exp_s5} - {2'b00, prs_act_data_s5[lane*VALUE_W+7+:8]} +
                    {9'd0, binade_s5};
      if (!prs_act_mask_s5[lane] || (prs_act_data_s5[lane*VALUE_W+7+:8] == 8'd0)) begin
        sig_s5[lane*8+:8] = 8'd0;
      end else begin
        sig_s5[lane*8+:8] = {1'b1, prs_act_data_s5[lane*VALUE_W+:7]};
      end
      // x above absmax is only seen when memory changed between the passes
      sat_s5[lane] = distance_s5[9] && (sig_s5[lane*8+:8] != 8'd0);
      if (distance_s5[9]) begin
        shift_s5[lane*SHIFT_W+:SHIFT_W] = 4'd0;
      end else if (distance_s5 > {6'd0, SHIFT_ZERO}) begin
        shift_s5[lane*SHIFT_W+:SHIFT_W] = SHIFT_ZERO;
      end else begin
        shift_s5[lane*SHIFT_W+:SHIFT_W] = distance_s5[SHIFT_W-1:0];
      end
      sign_s5[lane] = prs_act_data_s5[lane*VALUE_W+15];
    end
  end

  prs_gated_reg #(
      .WIDTH(SIG_W + VALUES * (8 + SHIFT_W + 2) + META_W)
  ) u_stage_s6 (
      .clk(clk),
      .load(valid[5]),
      .d({inv_sig_s5, sig_s5, shift_s5, sat_s5, sign_s5, prs_act_meta_s5}),
      .q({
        prs_act_inv_s6,
        prs_act_sig_s6,
        prs_act_shift_s6,
        prs_act_sat_s6,
        prs_act_sign_s6,
        prs_act_meta_s6
      })
  );

  // STAGE 7: PARTIAL PRODUCTS
  wire [VALUES*PART_W-1:0] prs_act_part_low_s7;
  wire [VALUES*PART_W-1:0] prs_act_part_high_s7;
  wire [VALUES*SHIFT_W-1:0] prs_act_shift_s7;
  wire [VALUES-1:0] prs_act_sat_s7;
  wire [VALUES-1:0] prs_act_sign_s7;
  wire [META_W-1:0] prs_act_meta_s7;

  reg [VALUES*PART_W-1:0] part_low_s6;
  reg [VALUES*PART_W-1:0] part_high_s6;

  always @(*) begin
    for (lane = 0; lane < VALUES; lane = lane + 1) begin
      part_low_s6[lane*PART_W+:PART_W] =
          {{SIG_W{1'b0}}, prs_act_sig_s6[lane*8+:4]} * {4'd0, prs_act_inv_s6};
      part_high_s6[lane*PART_W+:PART_W] =
          {{SIG_W{1'b0}}, prs_act_sig_s6[lane*8+4+:4]} * {4'd0, prs_act_inv_s6};
    end
  end

  prs_gated_reg #(
      .WIDTH(VALUES * (2 * PART_W + SHIFT_W + 2) + META_W)
  ) u_stage_s7 (
      .clk(clk),
      .load(valid[6]),
      .d({
        part_low_s6,
        part_high_s6,
        prs_act_shift_s6,
        prs_act_sat_s6,
        prs_act_sign_s6,
        prs_act_meta_s6
      }),
      .q({
        prs_act_part_low_s7,
        prs_act_part_high_s7,
        prs_act_shift_s7,
        prs_act_sat_s7,
        prs_act_sign_s7,
        prs_act_meta_s7
      })
  );

  // STAGE 8: PRODUCT
  wire [VALUES*PROD_W-1:0] prs_act_prod_s8;
  wire [VALUES*SHIFT_W-1:0] prs_act_shift_s8;
  wire [VALUES-1:0] prs_act_sat_s8;
  wire [VALUES-1:0] prs_act_sign_s8;
  wire [META_W-1:0] prs_act_meta_s8;

  reg [VALUES*PROD_W-1:0] prod_s7;

  always @(*) begin
    for (lane = 0; lane < VALUES; lane = lane + 1) begin
      prod_s7[lane*PROD_W+:PROD_W] = {4'd0, prs_act_part_low_s7[lane*PART_W+:PART_W]} +
          {prs_act_part_high_s7[lane*PART_W+:PART_W], 4'd0};
    end
  end

  prs_gated_reg #(
      .WIDTH(VALUES * (PROD_W + SHIFT_W + 2) + META_W)
  ) u_stage_s8 (
      .clk (clk),
      .load(valid[7]),
      .d   ({prod_s7, prs_act_shift_s7, prs_act_sat_s7, prs_act_sign_s7, prs_act_meta_s7}),
      .q   ({prs_act_prod_s8, prs_act_shift_s8, prs_act_sat_s8, prs_act_sign_s8, prs_act_meta_s8})
  );

  // STAGE 9: ROUND HALF EVEN
  // The integer part sits above bit 24 + shift. A shift of nine leaves
  // nothing at or above one half, so two guard zeros are placed on top.
  wire [VALUES*Q_W-1:0] prs_act_int_s9;
  wire [VALUES-1:0] prs_act_up_s9;
  wire [VALUES-1:0] prs_act_sat_s9;
  wire [VALUES-1:0] prs_act_sign_s9;
  wire [META_W-1:0] prs_act_meta_s9;

  reg [PROD_W+1:0] shifted_s8;
  reg [PROD_W+1:0] below_half_s8;
  reg [VALUES*Q_W-1:0] int_s8;
  reg [VALUES-1:0] up_s8;

  always @(*) begin
    for (lane = 0; lane < VALUES; lane = lane + 1) begin
      shifted_s8 = {2'b00, prs_act_prod_s8[lane*PROD_W+:PROD_W]} >>
          prs_act_shift_s8[lane*SHIFT_W+:SHIFT_W];
      below_half_s8 = ({{(PROD_W - SIG_W + 2) {1'b0}}, 1'b1, {(SIG_W - 1) {1'b0}}} <<
                       prs_act_shift_s8[lane*SHIFT_W+:SHIFT_W]) - 1'b1;
      int_s8[lane*Q_W+:Q_W] = shifted_s8[SIG_W+:Q_W];
      up_s8[lane] = shifted_s8[SIG_W-1] &&
          (shifted_s8[SIG_W] ||
           (|({2'b00, prs_act_prod_s8[lane*PROD_W+:PROD_W]} & below_half_s8)));
    end
  end

  prs_gated_reg #(
      .WIDTH(VALUES * (Q_W + 3) + META_W)
  ) u_stage_s9 (
      .clk (clk),
      .load(valid[8]),
      .d   ({int_s8, up_s8, prs_act_sat_s8, prs_act_sign_s8, prs_act_meta_s8}),
      .q   ({prs_act_int_s9, prs_act_up_s9, prs_act_sat_s9, prs_act_sign_s9, prs_act_meta_s9})
  );

  // STAGE 10: CLAMP AND SIGN
  reg [Q_W:0] magnitude_s9;
  reg [Q_W-1:0] clamped_s9;
  reg [VALUES*Q_W-1:0] q_s9;
  wire [META_W-1:0] prs_act_meta_s10;

  always @(*) begin
    for (lane = 0; lane < VALUES; lane = lane + 1) begin
      magnitude_s9 = {1'b0, prs_act_int_s9[lane*Q_W+:Q_W]} + {{Q_W{1'b0}}, prs_act_up_s9[lane]};
      if (prs_act_sat_s9[lane] || (magnitude_s9 > {1'b0, Q_MAX})) begin
        clamped_s9 = Q_MAX;
      end else begin
        clamped_s9 = magnitude_s9[Q_W-1:0];
      end
      q_s9[lane*Q_W+:Q_W] = prs_act_sign_s9[lane] ? (~clamped_s9 + 1'b1) : clamped_s9;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_q_valid_s10 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_q_valid_s10 <= 1'b0;
    end else begin
      prs_act_q_valid_s10 <= valid[9];
    end
  end

  prs_gated_reg #(
      .WIDTH(VALUES * Q_W + META_W)
  ) u_stage_s10 (
      .clk (clk),
      .load(valid[9]),
      .d   ({q_s9, prs_act_meta_s9}),
      .q   ({prs_act_q_s10, prs_act_meta_s10})
  );

  // TOKEN SUM
  // Sums of four q, then of up to four such sums, then the last add and the
  // running sum, each as a balanced tree. The sum lands two cycles after the
  // q group, ahead of the three-cycle minimum through the buffers behind, so
  // a token's sum is ready when its count rises.
  reg [1:0] sum_valid;
  wire [FOURS*FOUR_W-1:0] prs_act_four_s11;
  wire [SIXTEENS*SIXTEEN_W-1:0] prs_act_sixteen_s12;
  wire [META_W-1:0] prs_act_meta_s11;
  wire [META_W-1:0] prs_act_meta_s12;
  reg [TSUM_W-1:0] token_sum;
  reg [FOURS*FOUR_W-1:0] four_s10;
  reg [SIXTEENS*SIXTEEN_W-1:0] sixteen_s11;
  reg [SIXTEEN_W:0] beat_sum_s12;
  reg [FOUR_W*4-1:0] wide_q;
  reg [SIXTEEN_W*4-1:0] wide_four;
  integer part;
  integer item;

  always @(*) begin
    for (part = 0; part < FOURS; part = part + 1) begin
      for (item = 0; item < 4; item = item + 1) begin
        wide_q[item*FOUR_W+:FOUR_W] = {
          {(FOUR_W - Q_W) {prs_act_q_s10[(part*4+item)*Q_W+Q_W-1]}},
          prs_act_q_s10[(part*4+item)*Q_W+:Q_W]
        };
      end
      four_s10[part*FOUR_W+:FOUR_W] = (wide_q[0+:FOUR_W] + wide_q[FOUR_W+:FOUR_W]) +
                                      (wide_q[2*FOUR_W+:FOUR_W] + wide_q[3*FOUR_W+:FOUR_W]);
    end
    for (part = 0; part < SIXTEENS; part = part + 1) begin
      for (item = 0; item < 4; item = item + 1) begin
        if (part * 4 + item < FOURS) begin
          wide_four[item*SIXTEEN_W+:SIXTEEN_W] = {
            {(SIXTEEN_W - FOUR_W) {prs_act_four_s11[(part*4+item)*FOUR_W+FOUR_W-1]}},
            prs_act_four_s11[(part*4+item)*FOUR_W+:FOUR_W]
          };
        end else begin
          wide_four[item*SIXTEEN_W+:SIXTEEN_W] = {SIXTEEN_W{1'b0}};
        end
      end
      sixteen_s11[part*SIXTEEN_W+:SIXTEEN_W] =
          (wide_four[0+:SIXTEEN_W] + wide_four[SIXTEEN_W+:SIXTEEN_W]) +
          (wide_four[2*SIXTEEN_W+:SIXTEEN_W] + wide_four[3*SIXTEEN_W+:SIXTEEN_W]);
    end
    beat_sum_s12 = {(SIXTEEN_W + 1) {1'b0}};
    for (part = 0; part < SIXTEENS; part = part + 1) begin
      beat_sum_s12 = beat_sum_s12 + {
        prs_act_sixteen_s12[part*SIXTEEN_W+SIXTEEN_W-1],
        prs_act_sixteen_s12[part*SIXTEEN_W+:SIXTEEN_W]
      };
    end
  end

  wire [TSUM_W-1:0] token_sum_s12 = (prs_act_meta_s12[META_W-1] ? {TSUM_W{1'b0}} : token_sum) +
      {{(TSUM_W - SIXTEEN_W - 1) {beat_sum_s12[SIXTEEN_W]}}, beat_sum_s12};
  wire tlast_s12 = prs_act_meta_s12[META_W-2];
  wire [TOKEN_W:0] index_s12 = prs_act_meta_s12[TOKEN_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 2'd0;
    end else if (prs_seq_flush) begin
      sum_valid <= 2'd0;
    end else begin
      sum_valid <= {sum_valid[0], prs_act_q_valid_s10};
    end
  end

  prs_gated_reg #(
      .WIDTH(FOURS * FOUR_W + META_W)
  ) u_sum_s11 (
      .clk (clk),
      .load(prs_act_q_valid_s10),
      .d   ({four_s10, prs_act_meta_s10}),
      .q   ({prs_act_four_s11, prs_act_meta_s11})
  );

  prs_gated_reg #(
      .WIDTH(SIXTEENS * SIXTEEN_W + META_W)
  ) u_sum_s12 (
      .clk (clk),
      .load(sum_valid[0]),
      .d   ({sixteen_s11, prs_act_meta_s11}),
      .q   ({prs_act_sixteen_s12, prs_act_meta_s12})
  );

  always @(posedge clk) begin
    if (sum_valid[1]) begin
      token_sum <= token_sum_s12;
    end
  end

  // PER-TOKEN SUMS
  // Each token's sum is written whole on its own gated register. An entry has
  // no reset, because it is written before its token's count rises and
  // nothing reads it earlier.
  wire tsum_write = sum_valid[1] && tlast_s12;

  genvar entry;
  generate
    for (entry = 0; entry < SLOT_TOKENS; entry = entry + 1) begin : g_tsum
      localparam [TOKEN_W:0] INDEX = entry;

      prs_gated_reg #(
          .WIDTH(TSUM_W)
      ) u_sum (
          .clk (clk),
          .load(tsum_write && (index_s12 == INDEX)),
          .d   (token_sum_s12),
          .q   (prs_act_tsum[entry*TSUM_W+:TSUM_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_tsum_done <= {SLOT_TOKENS{1'b0}};
    end else if (prs_seq_flush) begin
      prs_act_tsum_done <= {SLOT_TOKENS{1'b0}};
    end else begin
      if (prs_act_accept) begin
        prs_act_tsum_done[prs_seq_act_slot*PRS_MAX_BATCH+:PRS_MAX_BATCH] <= {PRS_MAX_BATCH{1'b0}};
      end
      if (tsum_write) begin
        prs_act_tsum_done[index_s12] <= 1'b1;
      end
    end
  end

endmodule
