// Activation scratchpad: eight word-interleaved banks with an unaligned read port.
module prs_act_spad (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         prs_tbl_sp_rd_valid,
    input  wire [ 15:0] prs_tbl_sp_rd_addr,
    output reg  [255:0] prs_act_sp_rd_data,
    input  wire         prs_act_wr_req,
    input  wire [ 10:0] prs_act_wr_word,
    input  wire [255:0] prs_act_wr_data,
    output wire         prs_act_wr_grant
);

  localparam integer BANKS = 8;
  localparam integer BANK_DEPTH = 256;
  localparam integer BANK_ADDR_W = 8;
  localparam integer WORD_W = 256;
  localparam integer WORD_ADDR_W = 11;

  // READ WORDS
  // An unaligned read needs the word after the addressed one as well, which
  // always sits in the next bank.
  wire [WORD_ADDR_W-1:0] low_word = prs_tbl_sp_rd_addr[15:5];
  wire [WORD_ADDR_W-1:0] high_word = low_word + 1'b1;
  wire                   need_high = (prs_tbl_sp_rd_addr[4:0] != 5'd0);
  wire [            2:0] low_bank = low_word[2:0];
  wire [            2:0] high_bank = high_word[2:0];
  wire [            2:0] wr_bank = prs_act_wr_word[2:0];

  // Reads win a bank conflict and the writer waits.
  assign prs_act_wr_grant = prs_act_wr_req &&
      !(prs_tbl_sp_rd_valid && ((wr_bank == low_bank) || (need_high && (wr_bank == high_bank))));

  wire [BANKS*WORD_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire read_low = prs_tbl_sp_rd_valid && (low_bank == bank);
      wire read_high = prs_tbl_sp_rd_valid && need_high && (high_bank == bank);
      wire write = prs_act_wr_grant && (wr_bank == bank);
      reg [BANK_ADDR_W-1:0] addr;

      always @(*) begin
        if (read_low) begin
          addr = low_word[WORD_ADDR_W-1:3];
        end else if (read_high) begin
          addr = high_word[WORD_ADDR_W-1:3];
        end else begin
          addr = prs_act_wr_word[WORD_ADDR_W-1:3];
        end
      end

      prs_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (read_low || read_high || write),
          .we   (write),
          .addr (addr),
          .wdata(prs_act_wr_data),
          .rdata(bank_rdata[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // ALIGN
  // Byte p of the window's merged word comes from the addressed word when p
  // is at or past the offset and from the word after it otherwise. Turning
  // the merged word down by the offset then gives the 32 bytes from the
  // address, with one bank select per byte instead of two whole-word selects.
  reg [2:0] low_bank_s1;
  reg [4:0] offset_s1;
  reg [2:0] byte_bank_s1;
  reg [WORD_W-1:0] merged_s1;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < WORD_W / 8; byte_index = byte_index + 1) begin
      byte_bank_s1 = (byte_index >= offset_s1) ? low_bank_s1 : low_bank_s1 + 1'b1;
      merged_s1[byte_index*8+:8] = bank_rdata[byte_bank_s1*WORD_W+byte_index*8+:8];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the low word of the turned pair is used
  wire [2*WORD_W-1:0] aligned_s1 = {merged_s1, merged_s1} >> {offset_s1, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_bank_s1 <= 3'd0;
      offset_s1   <= 5'd0;
    end else begin
      if (prs_tbl_sp_rd_valid) begin
        low_bank_s1 <= low_bank;
        offset_s1   <= prs_tbl_sp_rd_addr[4:0];
      end
    end
  end

  // The table builder takes the data exactly two cycles after its read, so
  // the register loads every cycle and needs no enable.
  always @(posedge clk) begin
    prs_act_sp_rd_data <= aligned_s1[WORD_W-1:0];
  end

endmodule
