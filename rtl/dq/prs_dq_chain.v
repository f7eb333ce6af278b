// Compensated accumulation steps of the per-group path, one per span of an op.
module prs_dq_chain #(
    parameter integer BUILD_R  = 0,
    parameter integer SPANS    = 3,
    parameter integer CTRL_W   = 23,
    parameter integer STEP_LAT = 10
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ctrl,
    in_spread,
    in_resume,
    in_absmax,
    in_pair,
    in_terms,
    in_terms_low,
    out_valid,
    out_ctrl,
    out_absmax,
    out_sums,
    out_errs
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP_W = PRS_DQ_FP_W;
  localparam integer PAIR_W = PRS_DQ_PAIR_W;
  localparam integer LOW_LAT = PRS_DQ_IMUL_LAT + 1;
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
  input wire [14:0] in_absmax;
  input wire [SPANS*PAIR_W-1:0] in_pair;
  input wire [SPANS*FP_W-1:0] in_terms;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPANS*FP_W-1:0] in_terms_low;  // build R only
  /* verilator lint_on UNUSEDSIGNAL */
  // op at the end of the chain
  output wire out_valid;
  output wire [CTRL_W-1:0] out_ctrl;
  output wire [14:0] out_absmax;
  output wire [SPANS*FP_W-1:0] out_sums;
  output wire [SPANS*FP_W-1:0] out_errs;

  // STEPS IN ASCENDING K
  // In a chained op step j adds span j to the (s, e) of step j - 1. In a
  // spread op step j adds span j to the (s, e) of the row in lane j, so that
  // (s, e) is delayed to meet the step, and the step's result is delayed to
  // the end of the chain.
  wire [FP_W-1:0] step_sum_in[0:SPANS-1];
  wire [FP_W-1:0] step_err_in[0:SPANS-1];
  wire [FP_W-1:0] step_sum_out[0:SPANS-1];
  wire [FP_W-1:0] step_err_out[0:SPANS-1];
  wire [FP_W-1:0] step_term[0:SPANS-1];
  wire [FP_W-1:0] step_low[0:SPANS-1];

  genvar j;
  generate
    if (SPANS == 1) begin : g_loop
      assign step_sum_in[0] = in_resume ? step_sum_out[0] : in_pair[FP_W-1:0];
      assign step_err_in[0] = in_resume ? step_err_out[0] : in_pair[PAIR_W-1:FP_W];
    end else begin : g_head
      assign step_sum_in[0] = in_pair[FP_W-1:0];
      assign step_err_in[0] = in_pair[PAIR_W-1:FP_W];
    end

    for (j = 0; j < SPANS; j = j + 1) begin : g_step
      if (j == 0) begin : g_first
        assign step_term[j] = in_terms[FP_W-1:0];
      end else begin : g_later
        prs_dq_pipe #(
            .WIDTH(FP_W),
            .DEPTH(j * STEP_LAT)
        ) u_term_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (in_terms[j*FP_W+:FP_W]),
            .out_data(step_term[j])
        );

        // LANE PAIR FOR A SPREAD OP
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

        assign step_sum_in[j] = spread_here ? lane_pair[FP_W-1:0] : step_sum_out[j-1];
        assign step_err_in[j] = spread_here ? lane_pair[PAIR_W-1:FP_W] : step_err_out[j-1];
      end

      // Build R keeps the low part of each product, which step j adds to e
      // two adds after its high part.
      if (BUILD_R != 0) begin : g_low
        prs_dq_pipe #(
            .WIDTH(FP_W),
            .DEPTH(PRS_DQ_IMUL_LAT - LOW_LAT + j * STEP_LAT + 2 * PRS_DQ_ADD_LAT)
        ) u_low_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (in_terms_low[j*FP_W+:FP_W]),
            .out_data(step_low[j])
        );
      end else begin : g_no_low
        assign step_low[j] = {FP_W{1'b0}};
      end

      prs_dq_twosum #(
          .LOW(BUILD_R)
      ) u_step (
          .clk     (clk),
          .sum_in  (step_sum_in[j]),
          .err_in  (step_err_in[j]),
          .term    (step_term[j]),
          .term_low(step_low[j]),
          .sum_out (step_sum_out[j]),
          .err_out (step_err_out[j])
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
      .WIDTH(CTRL_W + 1 + 15),
      .DEPTH(CHAIN_LAT)
  ) u_out_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({in_ctrl, in_spread, in_absmax}),
      .out_data({out_ctrl, end_spread, out_absmax})
  );

  // LANE RESULTS
  // Lane 0 carries the chained result, or step 0's result in a spread op.
  localparam integer LAST = SPANS - 1;

  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_out
      if (j == LAST) begin : g_end
        assign out_sums[j*FP_W+:FP_W] = step_sum_out[j];
        assign out_errs[j*FP_W+:FP_W] = step_err_out[j];
      end else begin : g_early
        wire [PAIR_W-1:0] late;

        prs_dq_pipe #(
            .WIDTH(PAIR_W),
            .DEPTH((LAST - j) * STEP_LAT)
        ) u_late (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data ({step_err_out[j], step_sum_out[j]}),
            .out_data(late)
        );

        if (j == 0) begin : g_lane0
          assign out_sums[FP_W-1:0] = end_spread ? late[FP_W-1:0] : step_sum_out[LAST];
          assign out_errs[FP_W-1:0] = end_spread ? late[PAIR_W-1:FP_W] : step_err_out[LAST];
        end else begin : g_lane
          assign out_sums[j*FP_W+:FP_W] = late[FP_W-1:0];
          assign out_errs[j*FP_W+:FP_W] = late[PAIR_W-1:FP_W];
        end
      end
    end
  endgenerate

endmodule
