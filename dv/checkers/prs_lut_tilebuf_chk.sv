// Bound checker of the tile buffer.
module prs_lut_tilebuf_chk (
    input wire clk,
    input wire rst_n,
    input wire prs_lut_wr_push,
    input wire queue_in_ready,
    input wire queue_valid,
    input wire queue_pop,
    input wire prs_lut_rd_valid_s1,
    input wire read_bank,
    input wire head_bank
);

  // WRITE SKID
  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) prs_lut_wr_push |-> queue_in_ready);

  // BANK CONFLICT
  a_read_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_pop && prs_lut_rd_valid_s1) |-> (read_bank != head_bank));

  a_head_written_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_valid && !prs_lut_rd_valid_s1) |-> queue_pop);

endmodule

bind prs_lut_tilebuf prs_lut_tilebuf_chk u_prs_lut_tilebuf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .prs_lut_wr_push    (prs_lut_wr_push),
    .queue_in_ready     (queue_in_ready),
    .queue_valid        (queue_valid),
    .queue_pop          (queue_pop),
    .prs_lut_rd_valid_s1(prs_lut_rd_valid_s1),
    .read_bank          (read_bank),
    .head_bank          (head_bank)
);
