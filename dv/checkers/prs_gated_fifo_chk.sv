// Bound checker of the gated-register FIFO.
module prs_gated_fifo_chk #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 2,
    parameter integer COUNT_W = 2,
    parameter integer PRELOAD = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               push,
    input wire [  WIDTH-1:0] push_data,
    input wire               pop,
    input wire               valid,
    input wire [COUNT_W-1:0] count,
    input wire [  WIDTH-1:0] head,
    input wire [  DEPTH-1:0] write_sel,
    input wire [  DEPTH-1:0] read_sel
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] EMPTY = {COUNT_W{1'b0}};
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  // SHADOW QUEUE
  // A plain array with binary pointers, written with every push, gives the
  // value each head must have.
  reg [WIDTH-1:0] shadow[0:DEPTH-1];
  reg [PTR_W-1:0] shadow_write;
  reg [PTR_W-1:0] shadow_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write <= {PTR_W{1'b0}};
      shadow_read  <= {PTR_W{1'b0}};
    end else if (clear) begin
      shadow_write <= {PTR_W{1'b0}};
      shadow_read  <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        shadow_write <= (shadow_write == LAST) ? {PTR_W{1'b0}} : shadow_write + 1'b1;
      end
      if (pop) begin
        shadow_read <= (shadow_read == LAST) ? {PTR_W{1'b0}} : shadow_read + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear && push) begin
      shadow[shadow_write] <= push_data;
    end
  end

  // EXPECTED WRITE POINTER
  // The read pointer turned on by the count.
  reg [DEPTH-1:0] write_expected;
  integer step;

  always @(*) begin
    write_expected = read_sel;
    for (step = 0; step < DEPTH; step = step + 1) begin
      if (step < count) begin
        write_expected = DEPTH'({write_expected, write_expected} >> (DEPTH - 1));
      end
    end
  end

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // OCCUPANCY
  // A count that has no code above full cannot pass it, so the bound then
  // rests on the push and pop checks below.
  generate
    if ((1 << COUNT_W) > DEPTH + 1) begin : g_count_bound
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
    end
  endgenerate

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count != EMPTY));

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && !clear) |-> valid);

  // A push into a full FIFO is legal only with a pop, and never when the free
  // entry loads ahead of the push, because then no entry took the data.
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !clear) |-> (count != FULL) || (pop && (PRELOAD != 1)));

  generate
    if (PRELOAD == 2) begin : g_full_pops
      a_full_pops_preload :
      assert property (@(posedge clk) disable iff (!rst_n) ((count == FULL) && !clear) |-> pop);
    end
  endgenerate

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> (count == $past(
      count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop}
  )));

  // POINTERS
  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_sel));

  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(read_sel));

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n) write_sel == write_expected);

  // ORDER
  a_head_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> (head == shadow[shadow_read]));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid && !pop && !clear) |=> (valid && $stable(
      head
  )));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_gated_fifo prs_gated_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PRELOAD(PRELOAD)
) u_prs_gated_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .valid    (valid),
    .count    (count),
    .head     (head),
    .write_sel(write_sel),
    .read_sel (read_sel)
);
