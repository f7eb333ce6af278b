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
  localparam integer WQ_DEPTH = 2;  // slot pointers are one bit
  localparam integer CNT_W = 2;

  // WRITE QUEUE
  // Only the row address and the pointers are ordinary flops. Each entry's
  // lane row loads on its own gated clock, so it needs no enable mux.
  reg  [   CNT_W-1:0] queue_count;
  reg                 write_slot;
  reg                 head_slot;
  wire [WQ_DEPTH-1:0] slot_half;
  wire [   ROW_W-1:0] slot_row                                              [0:WQ_DEPTH-1];
  wire [  LROW_W-1:0] slot_data                                             [0:WQ_DEPTH-1];

  wire                queue_valid = (queue_count != {CNT_W{1'b0}});
  wire                queue_in_ready = (queue_count != WQ_DEPTH[CNT_W-1:0]);
  wire                queue_pop;
  wire                queue_push = prs_lut_wr_push && queue_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= {CNT_W{1'b0}};
      write_slot  <= 1'b0;
      head_slot   <= 1'b0;
    end else if (prs_seq_flush) begin
      queue_count <= {CNT_W{1'b0}};
      write_slot  <= 1'b0;
      head_slot   <= 1'b0;
    end else begin
      queue_count <= queue_count + {{(CNT_W - 1) {1'b0}}, queue_push}
          - {{(CNT_W - 1) {1'b0}}, queue_pop};
      if (queue_push) begin
        write_slot <= !write_slot;
      end
      if (queue_pop) begin
        head_slot <= !head_slot;
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < WQ_DEPTH; slot = slot + 1) begin : g_slot
      wire load = queue_push && (write_slot == slot);
      wire slot_gclk;
      reg held_half;
      reg [ROW_W-1:0] held_index;
      reg [LROW_W-1:0] held_row;

      always @(posedge clk) begin
        if (load) begin
          held_half  <= prs_lut_wr_half;
          held_index <= prs_lut_wr_row;
        end
      end

      prs_clk_gate u_gate (
          .clk (clk),
          .en  (load),
          .gclk(slot_gclk)
      );

      always @(posedge slot_gclk) begin
        held_row <= prs_lut_wr_data;
      end

      assign slot_half[slot] = held_half;
      assign slot_row[slot]  = held_index;
      assign slot_data[slot] = held_row;
    end
  endgenerate

  wire              head_half = slot_half[head_slot];
  wire [ ROW_W-1:0] head_row = slot_row[head_slot];
  wire [LROW_W-1:0] head_data = slot_data[head_slot];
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
