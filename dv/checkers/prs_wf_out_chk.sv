// Bound checker of the weight fetch output queue.
module prs_wf_out_chk (
    input wire clk,
    input wire rst_n,
    input wire queue_push,
    input wire queue_ready,
    input wire rd_valid_s2,
    input wire out_free,
    input wire queue_valid
);

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // OUTPUT CREDIT
  a_queue_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && !queue_ready));

  // ORDER
  // A read beat may skip the queue only when nothing older waits in it.
  a_bypass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid_s2 && !queue_push) |-> out_free && !queue_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_wf_out prs_wf_out_chk u_prs_wf_out_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_push (prs_wf_queue_push),
    .queue_ready(prs_wf_queue_ready),
    .rd_valid_s2(prs_wf_rd_valid_s2),
    .out_free   (prs_wf_out_free),
    .queue_valid(prs_wf_queue_valid)
);
