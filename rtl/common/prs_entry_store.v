// Two-bank entry store that reads a run of consecutive entries in one cycle.
module prs_entry_store #(
    parameter integer WORD_W   = 256,
    parameter integer ENTRY_W  = 16,
    parameter integer ENTRIES  = 3,
    parameter integer INDEX_W  = 6,
    parameter integer REGION_W = 3
) (
    clk,
    rst_n,
    clear,
    wr_valid,
    wr_ready,
    wr_region,
    wr_beat,
    wr_data,
    rd_valid,
    rd_need,
    rd_region,
    rd_base,
    rd_entries
);

  localparam integer OFFSET_W = $clog2(WORD_W / ENTRY_W);  // entry within a word
  localparam integer BASE_W = INDEX_W + OFFSET_W;
  localparam integer ADDR_W = REGION_W + INDEX_W - 1;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer OUT_W = ENTRY_W * ENTRIES;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;

  // beat writes
  input wire wr_valid;
  output wire wr_ready;
  input wire [REGION_W-1:0] wr_region;
  input wire [INDEX_W-2:0] wr_beat;
  input wire [2*WORD_W-1:0] wr_data;

  // entry reads, data one cycle after rd_valid
  input wire rd_valid;  // loads the entry select
  input wire rd_need;  // banks are read only when set
  input wire [REGION_W-1:0] rd_region;
  input wire [BASE_W-1:0] rd_base;  // first entry
  output wire [OUT_W-1:0] rd_entries;

  // READ ADDRESSES
  // Entries base onward lie in word w0 and possibly w0 + 1, which sit in
  // opposite parity banks, so both are read in one cycle.
  wire [INDEX_W-1:0] first_word = rd_base[BASE_W-1:OFFSET_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W-1:0] next_word = first_word + 1'b1;  // its parity is the opposite bank
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] first_addr = {rd_region, first_word[INDEX_W-1:1]};
  wire [ADDR_W-1:0] next_addr = {rd_region, next_word[INDEX_W-1:1]};
  wire [ADDR_W-1:0] bank0_rd_addr = first_word[0] ? next_addr : first_addr;
  wire [ADDR_W-1:0] bank1_rd_addr = first_word[0] ? first_addr : next_addr;

  reg [ADDR_W-1:0] bank0_tag;
  reg [ADDR_W-1:0] bank1_tag;
  reg bank0_tag_valid;
  reg bank1_tag_valid;

  // A single entry needs only the bank of its own word.
  wire fetch = rd_valid & rd_need;
  wire bank0_used = (ENTRIES > 1) | ~first_word[0];
  wire bank1_used = (ENTRIES > 1) | first_word[0];
  wire bank0_rd = fetch & bank0_used & ~(bank0_tag_valid & (bank0_tag == bank0_rd_addr));
  wire bank1_rd = fetch & bank1_used & ~(bank1_tag_valid & (bank1_tag == bank1_rd_addr));

  // WRITES YIELD TO READS
  // A beat is two words, the even one in bank 0 and the odd one in bank 1.
  wire [ADDR_W-1:0] wr_addr = {wr_region, wr_beat};
  assign wr_ready = ~bank0_rd & ~bank1_rd;
  wire wr = wr_valid & wr_ready;

  // TAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_tag <= {ADDR_W{1'b0}};
      bank1_tag <= {ADDR_W{1'b0}};
      bank0_tag_valid <= 1'b0;
      bank1_tag_valid <= 1'b0;
    end else if (clear) begin
      bank0_tag_valid <= 1'b0;
      bank1_tag_valid <= 1'b0;
    end else begin
      if (bank0_rd) begin
        bank0_tag <= bank0_rd_addr;
        bank0_tag_valid <= 1'b1;
      end else if (wr && bank0_tag == wr_addr) begin
        bank0_tag_valid <= 1'b0;
      end
      if (bank1_rd) begin
        bank1_tag <= bank1_rd_addr;
        bank1_tag_valid <= 1'b1;
      end else if (wr && bank1_tag == wr_addr) begin
        bank1_tag_valid <= 1'b0;
      end
    end
  end

  // BANKS
  // Each bank holds its last read word, so a later tag hit is served from there.
  wire [WORD_W-1:0] bank0_rdata;
  wire [WORD_W-1:0] bank1_rdata;

  prs_ram_sp_keep #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_bank0 (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (bank0_rd | wr),
      .we   (wr),
      .addr (wr ? wr_addr : bank0_rd_addr),
      .wdata(wr_data[WORD_W-1:0]),
      .rdata(bank0_rdata)
  );

  prs_ram_sp_keep #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_bank1 (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (bank1_rd | wr),
      .we   (wr),
      .addr (wr ? wr_addr : bank1_rd_addr),
      .wdata(wr_data[2*WORD_W-1:WORD_W]),
      .rdata(bank1_rdata)
  );

  // ENTRY SELECT
  reg first_odd_s1;
  reg [OFFSET_W-1:0] offset_s1;

  always @(posedge clk) begin
    if (rd_valid) begin
      first_odd_s1 <= first_word[0];
      offset_s1 <= rd_base[OFFSET_W-1:0];
    end
  end

  wire [2*WORD_W-1:0] window = first_odd_s1 ? {bank0_rdata, bank1_rdata} : {bank1_rdata, bank0_rdata};
  assign rd_entries = window[offset_s1*ENTRY_W+:OUT_W];

endmodule
