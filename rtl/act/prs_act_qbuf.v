// Buffer of quantized beats in two single-port banks, ahead of the writer.
module prs_act_qbuf #(
    parameter integer WIDTH = 256
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push_valid,
    input  wire [WIDTH-1:0] push_data,
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output reg  [      9:0] ram_count
);

  localparam integer BANK_DEPTH = 256;
  localparam integer BANK_ADDR_W = 8;
  localparam integer PTR_W = BANK_ADDR_W + 1;
  localparam integer COUNT_W = 10;
  // A read issues while the prefetch entries and the read in flight number
  // at most two, which keeps one read a cycle, so three entries suffice.
  localparam integer PREFETCH_ROOM_INT = 2;
  localparam integer PREFETCH_DEPTH = PREFETCH_ROOM_INT + 1;
  localparam integer PREFETCH_CNT_W = 3;
  localparam [PREFETCH_CNT_W-1:0] PREFETCH_ROOM = PREFETCH_ROOM_INT[PREFETCH_CNT_W-1:0];

  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg read_s1;
  reg read_bank_s1;
  wire [PREFETCH_CNT_W-1:0] prefetch_count;
  /* verilator lint_off UNUSEDSIGNAL */  // room is guaranteed, the bound checker watches it
  wire prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*WIDTH-1:0] bank_rdata;

  // BANK ARBITRATION
  // A push always wins its bank. Entries alternate banks, so a read that
  // loses one cycle is out of phase with the pushes from then on.
  wire wr_bank = wr_ptr[0];
  wire rd_bank = rd_ptr[0];
  wire read = (ram_count != {COUNT_W{1'b0}}) &&
              ((prefetch_count + {{(PREFETCH_CNT_W - 1) {1'b0}}, read_s1}) <= PREFETCH_ROOM) &&
              !(push_valid && (wr_bank == rd_bank));

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = push_valid && (wr_bank == bank);
      wire bank_read = read && (rd_bank == bank);

      prs_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? wr_ptr[PTR_W-1:1] : rd_ptr[PTR_W-1:1]),
          .wdata(push_data),
          .rdata(bank_rdata[bank*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr       <= {PTR_W{1'b0}};
      rd_ptr       <= {PTR_W{1'b0}};
      ram_count    <= {COUNT_W{1'b0}};
      read_s1      <= 1'b0;
      read_bank_s1 <= 1'b0;
    end else if (clear) begin
      wr_ptr       <= {PTR_W{1'b0}};
      rd_ptr       <= {PTR_W{1'b0}};
      ram_count    <= {COUNT_W{1'b0}};
      read_s1      <= 1'b0;
      read_bank_s1 <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count    <= ram_count + {{(COUNT_W - 1) {1'b0}}, push_valid} -
                      {{(COUNT_W - 1) {1'b0}}, read};
      read_s1 <= read;
      read_bank_s1 <= rd_bank;
    end
  end

  // PREFETCH
  prs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH_DEPTH),
      .CNT_W(PREFETCH_CNT_W)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (read_s1),
      .in_ready (prefetch_ready),
      .in_data  (bank_rdata[read_bank_s1*WIDTH+:WIDTH]),
      .out_valid(pop_valid),
      .out_ready(pop_ready),
      .out_data (pop_data),
      .count    (prefetch_count)
  );

endmodule
