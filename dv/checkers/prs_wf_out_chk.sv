// Bound checker of the weight fetch output queue.
module prs_wf_out_chk #(
    parameter integer DEPTH   = 3,
    parameter integer COUNT_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               push,
    input wire               pop,
    input wire               valid,
    input wire [  DEPTH-1:0] write_sel,
    input wire [  DEPTH-1:0] read_sel,
    input wire [COUNT_W-1:0] count
);

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // The write pointer leads the read pointer by the count.
  wire [DEPTH-1:0] read_ahead_1 = {read_sel[DEPTH-2:0], read_sel[DEPTH-1]};
  wire [DEPTH-1:0] read_ahead_2 = {read_ahead_1[DEPTH-2:0], read_ahead_1[DEPTH-1]};
  wire [DEPTH-1:0] write_expected = (count == 2'd1) ? read_ahead_1
      : (count == 2'd2) ? read_ahead_2 : read_sel;

  // OUTPUT CREDIT
  // The drain credit leaves an entry for every beat read from the banks.
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < DEPTH[COUNT_W-1:0]));

  a_pop_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != {COUNT_W{1'b0}}));

  // POINTERS
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count != {COUNT_W{1'b0}}));

  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_sel));

  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(read_sel));

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n) write_sel == write_expected);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_wf_out prs_wf_out_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_prs_wf_out_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (prs_wf_push),
    .pop      (prs_wf_pop),
    .valid    (prs_wf_valid),
    .write_sel(prs_wf_write_sel),
    .read_sel (prs_wf_read_sel),
    .count    (prs_wf_count)
);
