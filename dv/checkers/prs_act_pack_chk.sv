// Bound checker of the activation scratchpad writer.
module prs_act_pack_chk (
    input wire clk,
    input wire rst_n,
    input wire prs_seq_flush,
    input wire prs_act_accept,
    input wire prs_seq_act_slot,
    input wire job_in_ready,
    input wire pending,
    input wire consume,
    input wire token_done,
    input wire done_slot
);

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_accept |-> job_in_ready);

  // The token after a tail write always starts with a whole beat, so no
  // second tail can queue behind the first.
  a_single_pending :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush) pending |-> !consume);

  a_clear_apart_from_count :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_act_accept && token_done) |-> (prs_seq_act_slot != done_slot));

endmodule

bind prs_act_pack prs_act_pack_chk u_prs_act_pack_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prs_seq_flush   (prs_seq_flush),
    .prs_act_accept  (prs_act_accept),
    .prs_seq_act_slot(prs_seq_act_slot),
    .job_in_ready    (job_in_ready),
    .pending         (pending),
    .consume         (consume),
    .token_done      (token_done),
    .done_slot       (done_slot)
);
