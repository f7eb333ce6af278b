// Tile buffer: two lane-row-parity banks of single-port RAM with a write skid.
module prs_lut_tilebuf #(
    parameter integer LROW_W   = 768,
    parameter integer ROW_W    = 8,  // lane row within a tile
    parameter integer WQ_DEPTH = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              prs_seq_flush,
    // writer
    input  wire              prs_lut_wr_push,
    input  wire              prs_lut_wr_half,
    input  wire [ ROW_W-1:0] prs_lut_wr_row,
    input  wire [LROW_W-1:0] prs_lut_wr_data,
    output wire              prs_lut_wr_room,       // a push next cycle fits
    output wire              prs_lut_wr_done,       // a lane row reached the RAM
    output wire              prs_lut_wr_done_half,
    // reader
    input  wire              prs_lut_rd_valid_s1,
    input  wire              prs_lut_rd_half_s1,
    input  wire [ ROW_W-1:0] prs_lut_rd_row_s1,
    output wire [LROW_W-1:0] prs_lut_rd_data_s2
);

  localparam integer BANK_ADDR_W = ROW_W;  // half and row / 2
  localparam integer ENTRY_W = 1 + ROW_W + LROW_W;
  localparam integer CNT_W = 2;

  // WRITE QUEUE
  wire               queue_valid;
  wire               queue_pop;
  wire [ENTRY_W-1:0] queue_head;
  wire [  CNT_W-1:0] queue_count;
  wire               queue_in_ready;

  prs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(WQ_DEPTH),
      .CNT_W(CNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .in_valid (prs_lut_wr_push),
      .in_ready (queue_in_ready),
      .in_data  ({prs_lut_wr_half, prs_lut_wr_row, prs_lut_wr_data}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  wire              head_half = queue_head[ENTRY_W-1];
  wire [ ROW_W-1:0] head_row = queue_head[LROW_W+:ROW_W];
  wire [LROW_W-1:0] head_data = queue_head[LROW_W-1:0];
  wire              head_bank = head_row[0];

  // BANK ARBITRATION
  // The read wins a bank conflict, and the head waits in the queue.
  wire              read_bank = prs_lut_rd_row_s1[0];
  assign queue_pop = queue_valid && !(prs_lut_rd_valid_s1 && (read_bank == head_bank));

  wire [CNT_W-1:0] count_next = queue_count + {{(CNT_W - 1) {1'b0}}, prs_lut_wr_push}
      - {{(CNT_W - 1) {1'b0}}, queue_pop};
  assign prs_lut_wr_room      = (count_next < WQ_DEPTH[CNT_W-1:0]);
  assign prs_lut_wr_done      = queue_pop;
  assign prs_lut_wr_done_half = head_half;

  // BANKS
  wire [LROW_W-1:0] bank_data    [0:1];
  reg               read_bank_s2;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire read_en = prs_lut_rd_valid_s1 && (read_bank == bank);
      wire write_en = queue_pop && (head_bank == bank);
      wire [BANK_ADDR_W-1:0] read_addr = {prs_lut_rd_half_s1, prs_lut_rd_row_s1[ROW_W-1:1]};
      wire [BANK_ADDR_W-1:0] write_addr = {head_half, head_row[ROW_W-1:1]};

      prs_ram_sp #(
          .DEPTH (256),
          .WIDTH (LROW_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (read_en || write_en),
          .we   (write_en),
          .addr (read_en ? read_addr : write_addr),
          .wdata(head_data),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  // READ DATA
  always @(posedge clk) begin
    if (prs_lut_rd_valid_s1) begin
      read_bank_s2 <= read_bank;
    end
  end

  assign prs_lut_rd_data_s2 = bank_data[read_bank_s2];

  /* verilator lint_off UNUSEDSIGNAL */  // the queue is never pushed while full
  wire unused_in_ready = queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
