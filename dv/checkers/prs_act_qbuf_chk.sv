// Bound checker of the activation q buffer.
module prs_act_qbuf_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       push_valid,
    input wire       read_s1,
    input wire       prefetch_ready,
    input wire [9:0] ram_count
);

  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= 10'd512);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      push_valid |-> (ram_count < 10'd512));

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) read_s1 |-> prefetch_ready);

endmodule

bind prs_act_qbuf prs_act_qbuf_chk u_prs_act_qbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .push_valid    (push_valid),
    .read_s1       (read_s1),
    .prefetch_ready(prefetch_ready),
    .ram_count     (ram_count)
);
