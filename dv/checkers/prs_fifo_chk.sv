// Bound checker of the flop FIFO.
module prs_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             in_valid,
    input wire             in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // bound for waveform debug only
    input wire [WIDTH-1:0] in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire [CNT_W-1:0] count
);

  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] EMPTY = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  wire [CNT_W-1:0] count_in = (in_valid && in_ready) ? ONE : EMPTY;
  wire [CNT_W-1:0] count_out = (out_valid && out_ready) ? ONE : EMPTY;

  // OCCUPANCY
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);

  a_full_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == FULL) |-> !in_ready);

  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == EMPTY) |-> !out_valid);

  // ORDER
  // The head entry stays put until it is popped.
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready && !clear) |=> (out_valid && $stable(out_data)));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear |=> (count == $past(count + count_in - count_out)));

endmodule

bind prs_fifo prs_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_prs_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
