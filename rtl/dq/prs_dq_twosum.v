// One compensated accumulation step: (s, e) plus a term.
module prs_dq_twosum #(
    parameter integer LOW = 0
) (
    clk,
    sum_in,
    err_in,
    term,
    term_low,
    sum_out,
    err_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP_W = PRS_DQ_FP_W;
  localparam integer ADD_LAT = PRS_DQ_ADD_LAT;

  // PORTS
  input wire clk;
  input wire [FP_W-1:0] sum_in;
  input wire [FP_W-1:0] err_in;
  input wire [FP_W-1:0] term;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FP_W-1:0] term_low;  // two adds after term, read only with LOW
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [FP_W-1:0] sum_out;
  output wire [FP_W-1:0] err_out;

  // S PLUS TERM
  wire [FP_W-1:0] sum_next;
  wire [FP_W-1:0] sum_error;

  prs_dq_fadd u_sum (
      .clk(clk),
      .a  (sum_in),
      .b  (term),
      .sum(sum_next),
      .err(sum_error)
  );

  wire [FP_W-1:0] err_delayed;

  prs_dq_pipe #(
      .WIDTH(FP_W),
      .DEPTH(ADD_LAT)
  ) u_first_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (err_in),
      .out_data(err_delayed)
  );

  // E PLUS ROUNDING ERROR
  wire [FP_W-1:0] err_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] err_unused;  // the error of e plus error is dropped
  /* verilator lint_on UNUSEDSIGNAL */

  prs_dq_fadd u_err (
      .clk(clk),
      .a  (err_delayed),
      .b  (sum_error),
      .sum(err_next),
      .err(err_unused)
  );

  wire [FP_W-1:0] sum_new;

  prs_dq_pipe #(
      .WIDTH(FP_W),
      .DEPTH(ADD_LAT)
  ) u_second_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (sum_next),
      .out_data(sum_new)
  );

  generate
    if (LOW == 0) begin : g_pair
      assign sum_out = sum_new;
      assign err_out = err_next;
    end else begin : g_triple
      // E PLUS LOW PART OF THE TERM
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FP_W-1:0] err_low_unused;  // dropped as above
      /* verilator lint_on UNUSEDSIGNAL */

      prs_dq_fadd u_low (
          .clk(clk),
          .a  (err_next),
          .b  (term_low),
          .sum(err_out),
          .err(err_low_unused)
      );

      prs_dq_pipe #(
          .WIDTH(FP_W),
          .DEPTH(ADD_LAT)
      ) u_third_delay (
          .clk     (clk),
          .rst_n   (1'b1),
          .clear   (1'b0),
          .in_data (sum_new),
          .out_data(sum_out)
      );
    end
  endgenerate

endmodule
