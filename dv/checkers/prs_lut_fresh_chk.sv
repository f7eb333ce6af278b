// Bound checker: every lane of a table is rewritten before the table is handed over.
module prs_lut_fresh_chk #(
    parameter integer LANES = 96
) (
    input wire       clk,
    input wire       rst_n,
    input wire       prs_seq_flush,
    input wire       prs_tbl_tw_valid,
    input wire [6:0] prs_tbl_tw_lane,
    input wire       prs_tbl_tw_rep,
    input wire       prs_tbl_tdone
);

  localparam integer THIRD = LANES / 3;

  // LANES WRITTEN SINCE THE LAST HANDOVER
  // A stale lane would let a pass look up another slice's or token's table,
  // as in a packed tail whose upper thirds still held an older slice. The
  // writes of one table all come before its tdone, so one set serves both
  // copies of the array.
  reg  [LANES-1:0] written;
  wire [LANES-1:0] write_bits;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign write_bits[lane] = prs_tbl_tw_valid && ((prs_tbl_tw_lane == lane) ||
          ((LANES == 96) && prs_tbl_tw_rep && (prs_tbl_tw_lane == 7'(lane % THIRD))));
    end
  endgenerate

  wire [LANES-1:0] written_now = written | write_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= {LANES{1'b0}};
    end else if (prs_seq_flush || prs_tbl_tdone) begin
      written <= {LANES{1'b0}};
    end else begin
      written <= written_now;
    end
  end

  // HANDOVER
  a_table_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tdone |-> (written_now == {LANES{1'b1}}));

  c_table_complete :
  cover property (@(posedge clk) disable iff (!rst_n) prs_tbl_tdone && prs_tbl_tw_rep);

endmodule

bind prs_lut prs_lut_fresh_chk #(
    .LANES(LANES)
) u_prs_lut_fresh_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prs_seq_flush   (prs_seq_flush),
    .prs_tbl_tw_valid(prs_tbl_tw_valid),
    .prs_tbl_tw_lane (prs_tbl_tw_lane),
    .prs_tbl_tw_rep  (prs_tbl_tw_rep),
    .prs_tbl_tdone   (prs_tbl_tdone)
);
