// Bound checker of the tile buffer.
module prs_lut_tilebuf_chk #(
    parameter integer ROW_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             prs_lut_wr_push,
    input wire             prs_lut_wr_half,
    input wire [ROW_W-1:0] prs_lut_wr_row,
    input wire             queue_in_ready,
    input wire             queue_valid,
    input wire             queue_pop,
    input wire             head_half,
    input wire [ROW_W-1:0] head_row,
    input wire             prs_lut_rd_valid_s1,
    input wire             prs_lut_rd_half_s1,
    input wire [ROW_W-1:0] prs_lut_rd_row_s1,
    input wire             read_bank,
    input wire             head_bank
);

  localparam integer HALF_ROWS = 1 << ROW_W;

  // WRITTEN ROWS
  // Row 0 of a tile clears its half, and a row is then unwritten until its
  // queue entry reaches the RAM. A read must find its row written.
  reg [HALF_ROWS-1:0] landed[0:1];
  integer row;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed[0] <= '0;
      landed[1] <= '0;
    end else begin
      if (queue_pop) begin
        landed[head_half][head_row] <= 1'b1;
      end
      if (prs_lut_wr_push && (prs_lut_wr_row == '0)) begin
        for (row = 0; row < HALF_ROWS; row = row + 1) begin
          landed[prs_lut_wr_half][row] <= 1'b0;
        end
      end else if (prs_lut_wr_push) begin
        landed[prs_lut_wr_half][prs_lut_wr_row] <= 1'b0;
      end
    end
  end

  a_read_of_landed_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_lut_rd_valid_s1 |-> landed[prs_lut_rd_half_s1][prs_lut_rd_row_s1]);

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

bind prs_lut_tilebuf prs_lut_tilebuf_chk #(
    .ROW_W(ROW_W)
) u_prs_lut_tilebuf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .prs_lut_wr_push    (prs_lut_wr_push),
    .prs_lut_wr_half    (prs_lut_wr_half),
    .prs_lut_wr_row     (prs_lut_wr_row),
    .queue_in_ready     (queue_in_ready),
    .queue_valid        (queue_valid),
    .queue_pop          (queue_pop),
    .head_half          (head_half),
    .head_row           (head_row),
    .prs_lut_rd_valid_s1(prs_lut_rd_valid_s1),
    .prs_lut_rd_half_s1 (prs_lut_rd_half_s1),
    .prs_lut_rd_row_s1  (prs_lut_rd_row_s1),
    .read_bank          (read_bank),
    .head_bank          (head_bank)
);
