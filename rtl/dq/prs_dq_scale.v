// Weight scale store of four tiles, one or three consecutive entries read per cycle.
module prs_dq_scale #(
    parameter integer SPANS = 3
) (
    clk,
    rst_n,
    clear,
    wr_valid,
    wr_ready,
    wr_slot,
    wr_beat,
    wr_data,
    rd_en,
    rd_slot,
    rd_base,
    rd_scales
);

  // The shared tables are included whole, so most entries go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;
  // beat writes
  input wire wr_valid;
  output wire wr_ready;
  input wire [1:0] wr_slot;
  input wire [4:0] wr_beat;
  input wire [PRS_BEAT_W-1:0] wr_data;
  // entry reads, data one cycle after rd_en
  input wire rd_en;
  input wire [1:0] rd_slot;
  input wire [9:0] rd_base;
  output wire [16*SPANS-1:0] rd_scales;

  localparam integer WORD_W = 256;  // sixteen entries
  localparam integer DEPTH = 256;
  localparam integer AW = 8;

  // READ ADDRESSES
  // Entries base to base + 2 lie in word w0 and possibly w0 + 1, which sit
  // in opposite parity banks, so both are read in one cycle.
  wire [5:0] first_word = rd_base[9:4];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] next_word = first_word + 1'b1;  // its parity is the opposite bank
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW-1:0] first_addr = {1'b0, rd_slot, first_word[5:1]};
  wire [AW-1:0] next_addr = {1'b0, rd_slot, next_word[5:1]};
  wire [AW-1:0] bank0_rd_addr = first_word[0] ? next_addr : first_addr;
  wire [AW-1:0] bank1_rd_addr = first_word[0] ? first_addr : next_addr;

  reg [AW-1:0] bank0_tag;
  reg [AW-1:0] bank1_tag;
  reg bank0_tag_valid;
  reg bank1_tag_valid;

  // A single entry needs only the bank of its own word.
  wire bank0_used = (SPANS > 1) | ~first_word[0];
  wire bank1_used = (SPANS > 1) | first_word[0];
  wire bank0_rd = rd_en & bank0_used & ~(bank0_tag_valid & (bank0_tag == bank0_rd_addr));
  wire bank1_rd = rd_en & bank1_used & ~(bank1_tag_valid & (bank1_tag == bank1_rd_addr));

  // WRITES YIELD TO READS
  // A beat is two words, the even one in bank 0 and the odd one in bank 1.
  wire [AW-1:0] wr_addr = {1'b0, wr_slot, wr_beat};
  assign wr_ready = ~bank0_rd & ~bank1_rd;
  wire wr = wr_valid & wr_ready;

  // TAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_tag <= {AW{1'b0}};
      bank1_tag <= {AW{1'b0}};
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
      .ADDR_W(AW)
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
      .ADDR_W(AW)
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
  reg [3:0] offset_s1;

  always @(posedge clk) begin
    if (rd_en) begin
      first_odd_s1 <= first_word[0];
      offset_s1 <= rd_base[3:0];
    end
  end

  wire [2*WORD_W-1:0] window = first_odd_s1 ? {bank0_rdata, bank1_rdata} : {bank1_rdata, bank0_rdata};
  assign rd_scales = window[{1'b0, offset_s1, 4'b0}+:16*SPANS];

endmodule
