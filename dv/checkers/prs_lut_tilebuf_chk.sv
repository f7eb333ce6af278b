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
    .queue_in_ready     (queue_count != WQ_DEPTH[CNT_W-1:0]),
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

// Bound assertions of the tile buffer's pass order, seen from the array.
// The checker binds to the array, which sees the tile commands, and shares
// this file with the buffer's own checker.
/* verilator lint_off DECLFILENAME */
module prs_lut_tilebuf_order_chk #(
    parameter integer LANES = 96
) (
    clk,
    rst_n,
    prs_seq_flush,
    prs_seq_tc_lut_valid,
    prs_lut_tc_ready,
    prs_seq_tc_lut,
    prs_lut_wr_push,
    prs_lut_wr_half,
    prs_lut_wr_row,
    prs_dec_lr_data,
    prs_lut_rd_valid_s1,
    prs_lut_rd_half_s1,
    prs_lut_rd_row_s1,
    prs_lut_quarter_s2,
    prs_lut_used_s2
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer USED_W = LANES * PRS_GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire prs_seq_flush;
  input wire prs_seq_tc_lut_valid;
  input wire prs_lut_tc_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // rows and batch only
  input wire [PRS_TC_W-1:0] prs_seq_tc_lut;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire prs_lut_wr_push;
  input wire prs_lut_wr_half;
  input wire [7:0] prs_lut_wr_row;
  input wire [PRS_LROW_W-1:0] prs_dec_lr_data;
  input wire prs_lut_rd_valid_s1;
  input wire prs_lut_rd_half_s1;
  input wire [7:0] prs_lut_rd_row_s1;
  input wire [1:0] prs_lut_quarter_s2;
  input wire [USED_W-1:0] prs_lut_used_s2;

  localparam integer QUARTERS = PRS_SLICE_GROUPS / LANES;
  localparam integer RING = 4;  // more than the two halves

  // TILES
  // Each tile tracks one lane row, picked by an LFSR, whose data is recorded
  // when it is written and checked in every pass and quarter that reads it.
  reg [31:0] lfsr;
  reg [8:0] lrows_ring[0:RING-1];
  reg [3:0] batch_ring[0:RING-1];
  reg [8:0] track_ring[0:RING-1];
  reg [PRS_LROW_W-1:0] data_ring[0:RING-1];
  reg [1:0] tile_wr;
  reg [1:0] write_tile;
  reg [8:0] write_row;
  reg [1:0] read_tile;
  reg [3:0] read_pass;
  reg [1:0] read_quarter;
  reg [8:0] read_row;
  reg valid_s2;
  reg tracked_s2;
  reg [1:0] tile_s2;
  reg [1:0] quarter_s2;

  wire tc_take = prs_seq_tc_lut_valid && prs_lut_tc_ready;
  wire [8:0] tc_lrows = prs_seq_tc_lut[PRS_TC_LROWS+:9];
  wire [31:0] lfsr_next = {lfsr[30:0], 1'b0} ^ (lfsr[31] ? 32'h0400_0007 : 32'd0);
  wire write_last = (write_row + 9'd1 == lrows_ring[write_tile]);
  wire read_last_row = (read_row + 9'd1 == lrows_ring[read_tile]);
  wire read_last_quarter = (read_quarter == 2'(QUARTERS - 1));
  wire read_last_pass = (read_pass + 4'd1 == batch_ring[read_tile]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr         <= 32'h2468_ACE1;
      tile_wr      <= 2'd0;
      write_tile   <= 2'd0;
      write_row    <= 9'd0;
      read_tile    <= 2'd0;
      read_pass    <= 4'd0;
      read_quarter <= 2'd0;
      read_row     <= 9'd0;
      valid_s2     <= 1'b0;
    end else if (prs_seq_flush) begin
      tile_wr      <= 2'd0;
      write_tile   <= 2'd0;
      write_row    <= 9'd0;
      read_tile    <= 2'd0;
      read_pass    <= 4'd0;
      read_quarter <= 2'd0;
      read_row     <= 9'd0;
      valid_s2     <= 1'b0;
    end else begin
      if (tc_take) begin
        lfsr <= lfsr_next;
        lrows_ring[tile_wr] <= tc_lrows;
        batch_ring[tile_wr] <= prs_seq_tc_lut[PRS_TC_BATCH+:4];
        track_ring[tile_wr] <= 9'(lfsr[15:0] % {7'd0, tc_lrows});
        tile_wr <= tile_wr + 2'd1;
      end
      if (prs_lut_wr_push) begin
        if (write_row == track_ring[write_tile]) begin
          data_ring[write_tile] <= prs_dec_lr_data;
        end
        if (write_last) begin
          write_tile <= write_tile + 2'd1;
          write_row  <= 9'd0;
        end else begin
          write_row <= write_row + 9'd1;
        end
      end
      valid_s2 <= prs_lut_rd_valid_s1;
      if (prs_lut_rd_valid_s1) begin
        tracked_s2 <= (read_row == track_ring[read_tile]);
        tile_s2    <= read_tile;
        quarter_s2 <= read_quarter;
        if (!read_last_row) begin
          read_row <= read_row + 9'd1;
        end else begin
          read_row <= 9'd0;
          if (!read_last_quarter) begin
            read_quarter <= read_quarter + 2'd1;
          end else begin
            read_quarter <= 2'd0;
            if (!read_last_pass) begin
              read_pass <= read_pass + 4'd1;
            end else begin
              read_pass <= 4'd0;
              read_tile <= read_tile + 2'd1;
            end
          end
        end
      end
    end
  end

  wire [USED_W-1:0] tracked_quarter = data_ring[tile_s2][USED_W*quarter_s2+:USED_W];

  // ORDER
  // Lane rows are written in order into alternate halves, and every token
  // pass reads each quarter of each lane row once, in order.
  tilebuf_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   prs_lut_wr_push |-> prs_lut_wr_row == write_row[7:0] &&
                   prs_lut_wr_half == write_tile[0] && write_tile != tile_wr);
  tilebuf_read_order :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   prs_lut_rd_valid_s1 |-> prs_lut_rd_row_s1 == read_row[7:0] &&
                   prs_lut_rd_half_s1 == read_tile[0] && read_tile != tile_wr);
  tilebuf_read_quarter :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   valid_s2 |-> prs_lut_quarter_s2 == quarter_s2);
  tilebuf_tracked_row :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
                   valid_s2 && tracked_s2 |-> prs_lut_used_s2 == tracked_quarter);

endmodule
/* verilator lint_on DECLFILENAME */

bind prs_lut prs_lut_tilebuf_order_chk #(
    .LANES(LANES)
) u_prs_lut_tilebuf_order_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prs_seq_flush       (prs_seq_flush),
    .prs_seq_tc_lut_valid(prs_seq_tc_lut_valid),
    .prs_lut_tc_ready    (prs_lut_tc_ready),
    .prs_seq_tc_lut      (prs_seq_tc_lut),
    .prs_lut_wr_push     (prs_lut_wr_push),
    .prs_lut_wr_half     (prs_lut_wr_half),
    .prs_lut_wr_row      (prs_lut_wr_row),
    .prs_dec_lr_data     (prs_dec_lr_data),
    .prs_lut_rd_valid_s1 (prs_lut_rd_valid_s1),
    .prs_lut_rd_half_s1  (prs_lut_rd_half_s1),
    .prs_lut_rd_row_s1   (prs_lut_rd_row_s1),
    .prs_lut_quarter_s2  (prs_lut_quarter_s2),
    .prs_lut_used_s2     (prs_lut_used_s2)
);
