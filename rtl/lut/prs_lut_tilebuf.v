// Tile buffer: two lane-row-parity banks of single-port RAM with a write skid.
module prs_lut_tilebuf #(
    parameter integer LROW_W   = 768,
    parameter integer USED_W   = 768,  // lane row bits read in one pass
    parameter integer ROW_W    = 8     // lane row within a tile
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
    input  wire [       1:0] prs_lut_quarter_s2,
    output reg  [USED_W-1:0] prs_lut_rd_data_s2
);

  localparam integer BANK_ADDR_W = ROW_W;  // half and row / 2
  localparam integer QUARTERS = LROW_W / USED_W;
  localparam integer WQ_DEPTH = 2;
  localparam integer CNT_W = 2;

  // WRITE QUEUE
  // Each entry holds a whole lane row with its half and row index, and loads
  // on its own gated clock, so it needs no enable mux. The writer pushes only
  // in the cycle after wr_room, so a push always finds a free entry.
  localparam integer ENTRY_W = 1 + ROW_W + LROW_W;

  wire [ CNT_W-1:0] queue_count;
  wire              queue_valid;
  wire              queue_pop;
  wire              head_half;
  wire [ ROW_W-1:0] head_row;
  wire [LROW_W-1:0] head_data;

  prs_gated_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (WQ_DEPTH),
      .COUNT_W(CNT_W),
      .PRELOAD(0)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .push     (prs_lut_wr_push),
      .push_data({prs_lut_wr_half, prs_lut_wr_row, prs_lut_wr_data}),
      .pop      (queue_pop),
      .valid    (queue_valid),
      .count    (queue_count),
      .head     ({head_half, head_row, head_data})
  );

  wire head_bank = head_row[0];

  // BANK ARBITRATION
  // The read wins a bank conflict, and the head waits in the queue.
  wire read_bank = prs_lut_rd_row_s1[0];
  assign queue_pop = queue_valid && !(prs_lut_rd_valid_s1 && (read_bank == head_bank));

  wire [CNT_W-1:0] count_next = queue_count + {{(CNT_W - 1) {1'b0}}, prs_lut_wr_push}
      - {{(CNT_W - 1) {1'b0}}, queue_pop};
  assign prs_lut_wr_room      = (count_next < WQ_DEPTH[CNT_W-1:0]);
  assign prs_lut_wr_done      = queue_pop;
  assign prs_lut_wr_done_half = head_half;

  // BANKS
  wire [LROW_W-1:0] bank_data[0:1];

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
  // The bank and the quarter are chosen in one select, so a quarter pass
  // muxes only the lanes it uses.
  reg read_bank_s2;

  always @(posedge clk) begin
    if (prs_lut_rd_valid_s1) begin
      read_bank_s2 <= read_bank;
    end
  end

  generate
    if (QUARTERS == 1) begin : g_whole
      always @(*) begin
        prs_lut_rd_data_s2 = read_bank_s2 ? bank_data[1] : bank_data[0];
      end

      /* verilator lint_off UNUSEDSIGNAL */  // one pass uses every lane
      wire unused_quarter = |prs_lut_quarter_s2;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_quarter
      integer part;

      always @(*) begin
        prs_lut_rd_data_s2 = {USED_W{1'b0}};
        for (part = 0; part < 2 * QUARTERS; part = part + 1) begin
          prs_lut_rd_data_s2 = prs_lut_rd_data_s2 | ({USED_W{
            (prs_lut_quarter_s2 == part[2:1]) && (read_bank_s2 == part[0])
          }} & bank_data[part%2][(part/2)*USED_W+:USED_W]);
        end
      end
    end
  endgenerate

endmodule
