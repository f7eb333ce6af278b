// Accumulation steps of the per-group path, one per span of an op.
module prs_dq_chain #(
    parameter integer SPANS      = 3,
    parameter integer CTRL_W     = 23,
    parameter integer TERM_SIG_W = 40,
    parameter integer STEP_LAT   = 8
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ctrl,
    in_spread,
    in_resume,
    in_pair,
    in_terms,
    out_valid,
    out_ctrl,
    out_sums
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = PRS_DQ_SUM_W;
  localparam integer PAIR_W = PRS_DQ_PAIR_W;
  localparam integer TERM_W = 1 + PRS_DQ_EXP_W + TERM_SIG_W;
  localparam integer CHAIN_LAT = SPANS * STEP_LAT;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;
  // op at the products
  input wire in_valid;
  input wire [CTRL_W-1:0] in_ctrl;
  input wire in_spread;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire in_resume;  // read with one span per cycle
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPANS*PAIR_W-1:0] in_pair;
  input wire [SPANS*TERM_W-1:0] in_terms;  // exact products
  // op at the end of the chain
  output wire out_valid;
  output wire [CTRL_W-1:0] out_ctrl;
  output wire [SPANS*SUM_W-1:0] out_sums;

  // STEPS IN ASCENDING K
  // In a chained op step j adds span j to the sum of step j - 1. In a spread
  // op step j adds span j to the sum of the row in lane j, so that sum is
  // delayed to meet the step, and the step's result is delayed to the end of
  // the chain.
  wire [SUM_W-1:0] step_sum_in[0:SPANS-1];
  wire [SUM_W-1:0] step_sum_out[0:SPANS-1];
  wire [TERM_W-1:0] step_term[0:SPANS-1];

  genvar j;
  generate
    if (SPANS == 1) begin : g_loop
      assign step_sum_in[0] = in_resume ? step_sum_out[0] : in_pair[SUM_W-1:0];
    end else begin : g_head
      assign step_sum_in[0] = in_pair[SUM_W-1:0];
    end

    for (j = 0; j < SPANS; j = j + 1) begin : g_step
      if (j == 0) begin : g_first
        assign step_term[j] = in_terms[TERM_W-1:0];
      end else begin : g_later
        prs_dq_pipe #(
            .WIDTH(TERM_W),
            .DEPTH(j * STEP_LAT)
        ) u_term_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (in_terms[j*TERM_W+:TERM_W]),
            .out_data(step_term[j])
        );

        // LANE SUM FOR A SPREAD OP
        wire spread_here;
        wire [PAIR_W-1:0] lane_pair;

        prs_dq_pipe #(
            .WIDTH(1 + PAIR_W),
            .DEPTH(j * STEP_LAT)
        ) u_pair_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data ({in_spread, in_pair[j*PAIR_W+:PAIR_W]}),
            .out_data({spread_here, lane_pair})
        );

        assign step_sum_in[j] = spread_here ? lane_pair : step_sum_out[j-1];
      end

      prs_dq_wadd #(
          .TERM_SIG_W(TERM_SIG_W)
      ) u_step (
          .clk    (clk),
          .sum_in (step_sum_in[j]),
          .term   (step_term[j]),
          .sum_out(step_sum_out[j])
      );
    end
  endgenerate

  // CONTROL AT THE END
  /* verilator lint_off UNUSEDSIGNAL */
  wire end_spread;  // read with more than one span
  /* verilator lint_on UNUSEDSIGNAL */

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(CHAIN_LAT),
      .RESET(1)
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (in_valid),
      .out_data(out_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W + 1),
      .DEPTH(CHAIN_LAT)
  ) u_out_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({in_ctrl, in_spread}),
      .out_data({out_ctrl, end_spread})
  );

  // LANE RESULTS
  // Lane 0 carries the chained result, or step 0's result in a spread op.
  localparam integer LAST = SPANS - 1;

  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_out
      if (j == LAST) begin : g_end
        assign out_sums[j*SUM_W+:SUM_W] = step_sum_out[j];
      end else begin : g_early
        wire [SUM_W-1:0] late;

        prs_dq_pipe #(
            .WIDTH(SUM_W),
            .DEPTH((LAST - j) * STEP_LAT)
        ) u_late (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (step_sum_out[j]),
            .out_data(late)
        );

        if (j == 0) begin : g_lane0
          assign out_sums[SUM_W-1:0] = end_spread ? late : step_sum_out[LAST];
        end else begin : g_lane
          assign out_sums[j*SUM_W+:SUM_W] = late;
        end
      end
    end
  endgenerate

endmodule
