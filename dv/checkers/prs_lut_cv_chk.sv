// Bound checker of the array's correction entry queue.
module prs_lut_cv_chk #(
    parameter integer ACC_W  = 40,
    parameter integer SUM_W  = 35,
    parameter integer DEPTH  = 8,
    parameter integer CNT_W  = 4,
    parameter integer POP_AT = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               prs_seq_flush,
    input wire               prs_cor_cv_valid,
    input wire               prs_lut_cv_ready,
    input wire [3*ACC_W-1:0] prs_cor_cv_data,
    input wire               prs_lut_cv_ok,
    input wire               prs_lut_cv_take,
    input wire               queue_valid,
    input wire [  CNT_W-1:0] queue_count,
    input wire [  CNT_W-1:0] free_count,
    input wire [   POP_AT:1] claim_q,
    input wire               pop
);

  // HANDSHAKE
  a_cv_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_cor_cv_valid && !prs_lut_cv_ready) |=>
          (prs_cor_cv_valid && $stable(
      prs_cor_cv_data
  )));

  // KEPT BITS
  // The queue keeps SUM_W bits of each third, so every pushed third must be
  // the sign extension of them.
  function automatic bit entry_fits(input logic [3*ACC_W-1:0] data);
    for (int third = 0; third < 3; third++) begin
      logic [ACC_W-SUM_W:0] top = data[third*ACC_W+SUM_W-1+:ACC_W-SUM_W+1];
      if ((top != '0) && (top != '1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_entry_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_cor_cv_valid && prs_lut_cv_ready) |-> entry_fits(
      prs_cor_cv_data
  ));

  // CLAIMS
  // Every queued entry is either free or claimed by a lane row in flight.
  a_claims_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == free_count + CNT_W'($countones(
      claim_q
  )));

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= CNT_W'(DEPTH));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_cv_take |-> prs_lut_cv_ok);

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_valid);

  // COVERAGE
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !prs_lut_cv_ready);

endmodule

bind prs_lut_cv prs_lut_cv_chk #(
    .ACC_W (ACC_W),
    .SUM_W (SUM_W),
    .DEPTH (DEPTH),
    .CNT_W (CNT_W),
    .POP_AT(POP_AT)
) u_prs_lut_cv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prs_seq_flush   (prs_seq_flush),
    .prs_cor_cv_valid(prs_cor_cv_valid),
    .prs_lut_cv_ready(prs_lut_cv_ready),
    .prs_cor_cv_data (prs_cor_cv_data),
    .prs_lut_cv_ok   (prs_lut_cv_ok),
    .prs_lut_cv_take (prs_lut_cv_take),
    .queue_valid     (u_queue.valid),
    .queue_count     (queue_count),
    .free_count      (free_count),
    .claim_q         (claim_q),
    .pop             (pop)
);
