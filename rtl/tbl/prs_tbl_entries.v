// Forty table entries of one group of four activations.
module prs_tbl_entries (
    clk,
    prs_tbl_q_s4,
    prs_tbl_data_s6
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Q_W = 8;
  localparam integer GROUP_W = 4 * Q_W;
  localparam integer PAIR_CODES = 9;  // (t_a + 1) + 3 * (t_b + 1)
  localparam integer HIGH_FIRST = 4;  // the leading trit of an entry is positive
  localparam integer PAIR_W = (2 * PAIR_CODES - HIGH_FIRST) * PRS_TBL_VAL_W;
  localparam integer ZERO_PATTERN = 40;  // v of the all-zero group

  input wire clk;
  input wire [GROUP_W-1:0] prs_tbl_q_s4;
  output reg [PRS_TBL_DATA_W-1:0] prs_tbl_data_s6;

  // PAIR SUMS
  // Pair 0 holds t0 * q0 + t1 * q1 and pair 1 holds t2 * q2 + t3 * q3, each
  // for its trit codes, so every entry is one add of two pair sums. Pair 1
  // codes 0 to 3 have a negative leading trit, which no entry has, so they
  // are not built.
  reg [PAIR_W-1:0] prs_tbl_pair_s5;

  genvar pair;
  genvar code;
  genvar entry;

  generate
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_pair
      wire signed [PRS_TBL_VAL_W-1:0] low_q;
      wire signed [PRS_TBL_VAL_W-1:0] high_q;

      assign low_q = {
        {(PRS_TBL_VAL_W - Q_W) {prs_tbl_q_s4[2*pair*Q_W+Q_W-1]}}, prs_tbl_q_s4[2*pair*Q_W+:Q_W]
      };
      assign high_q = {
        {(PRS_TBL_VAL_W - Q_W) {prs_tbl_q_s4[(2*pair+1)*Q_W+Q_W-1]}},
        prs_tbl_q_s4[(2*pair+1)*Q_W+:Q_W]
      };

      for (code = pair * HIGH_FIRST; code < PAIR_CODES; code = code + 1) begin : g_code
        wire signed [PRS_TBL_VAL_W-1:0] low_term;
        wire signed [PRS_TBL_VAL_W-1:0] high_term;

        if (code % 3 == 2) begin : g_low_pos
          assign low_term = low_q;
        end else if (code % 3 == 0) begin : g_low_neg
          assign low_term = -low_q;
        end else begin : g_low_zero
          assign low_term = {PRS_TBL_VAL_W{1'b0}};
        end

        if (code / 3 == 2) begin : g_high_pos
          assign high_term = high_q;
        end else if (code / 3 == 0) begin : g_high_neg
          assign high_term = -high_q;
        end else begin : g_high_zero
          assign high_term = {PRS_TBL_VAL_W{1'b0}};
        end

        always @(posedge clk) begin
          prs_tbl_pair_s5[(pair*(PAIR_CODES-HIGH_FIRST)+code)*PRS_TBL_VAL_W+:PRS_TBL_VAL_W] <=
              low_term + high_term;
        end
      end
    end
  endgenerate

  // ENTRIES
  // Entry i has v = 40 + i, whose low two trits select the pair 0 code
  // v mod 9 and whose high two select the pair 1 code v / 9.
  generate
    for (entry = 1; entry <= PRS_TBL_ENTRIES - 1; entry = entry + 1) begin : g_entry
      localparam integer LOW_CODE = (ZERO_PATTERN + entry) % PAIR_CODES;
      localparam integer HIGH_CODE = (ZERO_PATTERN + entry) / PAIR_CODES;

      wire [PRS_TBL_VAL_W-1:0] low_sum;
      wire [PRS_TBL_VAL_W-1:0] high_sum;

      assign low_sum = prs_tbl_pair_s5[LOW_CODE*PRS_TBL_VAL_W+:PRS_TBL_VAL_W];
      assign high_sum =
          prs_tbl_pair_s5[(PAIR_CODES-HIGH_FIRST+HIGH_CODE)*PRS_TBL_VAL_W+:PRS_TBL_VAL_W];

      always @(posedge clk) begin
        prs_tbl_data_s6[(entry-1)*PRS_TBL_VAL_W+:PRS_TBL_VAL_W] <= low_sum + high_sum;
      end
    end
  endgenerate

endmodule
