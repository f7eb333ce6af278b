// Span bundle queue held in two RAM banks, with a small stage and head FIFO.
module prs_dq_bq #(
    parameter integer WIDTH = 111,
    parameter integer DEPTH = 16,
    parameter integer CNT_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [CNT_W-1:0] count
);

  localparam integer RAM_W = 256;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer BANK_DEPTH = DEPTH / 2;
  localparam integer HEAD_DEPTH = 3;

  // STATE
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W:0] ram_count;
  reg rd_pending;
  reg rd_bank;
  wire stage_valid;
  wire [1:0] stage_count;
  wire [2:0] head_count;

  // BYPASS, WRITE AND READ
  // A bundle goes straight to the head FIFO when nothing older is staged, in
  // the RAM or on its way out. Otherwise it waits in a two-entry stage and is
  // written from there, so the RAM ports depend on flops alone. Even entries
  // are in bank 0 and odd ones in bank 1. When a write and a read meet in one
  // bank the read goes first, unless the stage is full, and the write and read
  // of every later cycle then go to different banks for as long as both go on.
  wire ram_empty = (ram_count == {(PTR_W + 1) {1'b0}});
  wire stage_full = (stage_count == 2'd2);
  wire bypass = in_valid & ram_empty & (stage_count == 2'd0) & ~rd_pending &
      (head_count != HEAD_DEPTH[2:0]);
  wire write_wanted = stage_valid;
  wire read_wanted = ~ram_empty & (head_count + {2'b00, rd_pending} < HEAD_DEPTH[2:0]);
  wire bank_clash = write_wanted & read_wanted & (wr_ptr[0] == rd_ptr[0]);
  wire ram_write = write_wanted & ~(bank_clash & ~stage_full);
  wire ram_read = read_wanted & ~(bank_clash & stage_full);
  wire stage_push = in_valid & ~bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      ram_count <= {(PTR_W + 1) {1'b0}};
      rd_pending <= 1'b0;
      rd_bank <= 1'b0;
    end else if (clear) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      ram_count <= {(PTR_W + 1) {1'b0}};
      rd_pending <= 1'b0;
      rd_bank <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      ram_count <= ram_count + {{PTR_W{1'b0}}, ram_write} - {{PTR_W{1'b0}}, ram_read};
      rd_pending <= ram_read;
      rd_bank <= rd_ptr[0];
    end
  end

  // STAGE
  // The entry at the stage write pointer loads on every cycle. It is free
  // unless the stage is full, and a full stage always writes, so the entry
  // is freed in the same cycle.
  wire [WIDTH-1:0] stage_head;

  prs_gated_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (2),
      .COUNT_W(2),
      .PRELOAD(2)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (stage_push),
      .push_data(in_data),
      .pop      (ram_write),
      .valid    (stage_valid),
      .count    (stage_count),
      .head     (stage_head)
  );

  // BANKS
  wire [RAM_W-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_write = ram_write & (wr_ptr[0] == b);
      wire bank_read = ram_read & (rd_ptr[0] == b);

      prs_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (RAM_W),
          .ADDR_W(PTR_W - 1)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write | bank_read),
          .we   (bank_write),
          .addr (bank_write ? wr_ptr[PTR_W-1:1] : rd_ptr[PTR_W-1:1]),
          .wdata({{(RAM_W - WIDTH) {1'b0}}, stage_head}),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // HEAD FIFO
  // Read data is taken in the cycle after the read, because the macro does
  // not hold it. The free entry at the write pointer loads on every cycle,
  // so its clock gate is enabled from flops alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAM_W-1:0] ram_word = bank_rdata[rd_bank];  // upper bits are padding
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] head_in = rd_pending ? ram_word[WIDTH-1:0] : in_data;
  wire head_push = bypass | rd_pending;
  wire pop = out_valid & out_ready;

  prs_gated_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (HEAD_DEPTH),
      .COUNT_W(3),
      .PRELOAD(1)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (head_push),
      .push_data(head_in),
      .pop      (pop),
      .valid    (out_valid),
      .count    (head_count),
      .head     (out_data)
  );

  // OCCUPANCY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {CNT_W{1'b0}};
    end else if (clear) begin
      count <= {CNT_W{1'b0}};
    end else begin
      count <= count + {{(CNT_W - 1) {1'b0}}, in_valid} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

endmodule
