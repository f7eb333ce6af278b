// Bound checker of the weight fetch output queue.
module prs_wf_out_chk #(
    parameter integer DEPTH   = 3,
    parameter integer COUNT_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               flush,
    input wire               push,
    input wire               pop,
    input wire [COUNT_W-1:0] count
);

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // OUTPUT CREDIT
  // The drain credit leaves an entry for every beat read from the banks, so
  // a push never needs the pop of the same cycle.
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !flush) |-> (count < DEPTH[COUNT_W-1:0]));

  a_pop_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != {COUNT_W{1'b0}}));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_wf_out prs_wf_out_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_prs_wf_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(prs_wf_flush),
    .push (prs_wf_push),
    .pop  (prs_wf_pop),
    .count(prs_wf_count)
);
