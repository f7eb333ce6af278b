// Bound checker of the register slice.
module prs_seq_slice_chk #(
    parameter integer WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire             skid_valid
);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid);

  // HANDSHAKES
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);

  // A taken beat leaves on the next free output cycle, never dropped.
  a_taken_appears :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready && (!out_valid || out_ready)) |=> (out_valid && (out_data == $past(
      in_data
  ))));

endmodule

bind prs_seq_slice prs_seq_slice_chk #(
    .WIDTH(WIDTH)
) u_prs_seq_slice_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
