// Offset and residual store of two tiles, one residual row and three offsets read per cycle.
module prs_cor_meta (
    clk,
    rst_n,
    clear,
    of_valid,
    of_ready,
    of_half,
    of_beat,
    of_data,
    rs_valid,
    rs_ready,
    rs_half,
    rs_beat,
    rs_data,
    rd_valid,
    rd_half,
    rd_res,
    rd_beat,
    rd_slot,
    rd_ofs,
    rd_base,
    rd_row_s1,
    rd_offsets_s1
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = PRS_BEAT_W / 2;  // 32 offsets
  localparam integer OFS_DEPTH = 32;
  localparam integer OFS_AW = 5;
  localparam integer RES_W = PRS_BEAT_W;
  localparam integer RES_DEPTH = 128;
  localparam integer RES_AW = 7;
  localparam integer ROW_W = PRS_RES_ENTRIES * (PRS_RES_INDEX_W + 8);

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;

  // offset beats
  input wire of_valid;
  output wire of_ready;
  input wire of_half;
  input wire [3:0] of_beat;
  input wire [PRS_BEAT_W-1:0] of_data;

  // residual beats
  input wire rs_valid;
  output wire rs_ready;
  input wire rs_half;
  input wire [5:0] rs_beat;
  input wire [PRS_BEAT_W-1:0] rs_data;

  // reads, data one cycle after the request
  input wire rd_valid;
  input wire rd_half;
  input wire rd_res;  // residual row needed
  input wire [5:0] rd_beat;  // row / 7
  input wire [2:0] rd_slot;  // row mod 7
  input wire rd_ofs;  // offsets needed
  input wire [9:0] rd_base;  // first of three offset entries
  output wire [ROW_W-1:0] rd_row_s1;
  output wire [23:0] rd_offsets_s1;

  // OFFSET READ ADDRESSES
  // Entries base to base + 2 lie in word w0 and possibly w0 + 1, which sit in
  // opposite banks, so both words are read in one cycle.
  wire [4:0] first_word = rd_base[9:5];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] next_word = first_word + 1'b1;  // its parity picks the other bank
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFS_AW-1:0] first_addr = {rd_half, first_word[4:1]};
  wire [OFS_AW-1:0] next_addr = {rd_half, next_word[4:1]};
  wire [OFS_AW-1:0] bank0_rd_addr = first_word[0] ? next_addr : first_addr;
  wire [OFS_AW-1:0] bank1_rd_addr = first_word[0] ? first_addr : next_addr;
  wire [RES_AW-1:0] res_rd_addr = {rd_half, rd_beat};

  // TAGS
  // Every read word is kept in flops, so a read is skipped when the tag shows
  // the word is already there. Writes take the skipped cycles.
  reg [OFS_AW-1:0] bank0_tag;
  reg [OFS_AW-1:0] bank1_tag;
  reg [RES_AW-1:0] res_tag;
  reg bank0_tag_valid;
  reg bank1_tag_valid;
  reg res_tag_valid;

  wire ofs_req = rd_valid && rd_ofs;
  wire res_req = rd_valid && rd_res;
  wire bank0_rd = ofs_req && !(bank0_tag_valid && (bank0_tag == bank0_rd_addr));
  wire bank1_rd = ofs_req && !(bank1_tag_valid && (bank1_tag == bank1_rd_addr));
  wire res_rd = res_req && !(res_tag_valid && (res_tag == res_rd_addr));

  // WRITES YIELD TO READS
  // An offset beat is two words, the even one in bank 0 and the odd one in bank 1.
  wire [OFS_AW-1:0] of_addr = {of_half, of_beat};
  wire [RES_AW-1:0] rs_addr = {rs_half, rs_beat};

  assign of_ready = !bank0_rd && !bank1_rd;
  assign rs_ready = !res_rd;

  wire of_wr = of_valid && of_ready;
  wire rs_wr = rs_valid && rs_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_tag       <= {OFS_AW{1'b0}};
      bank1_tag       <= {OFS_AW{1'b0}};
      res_tag         <= {RES_AW{1'b0}};
      bank0_tag_valid <= 1'b0;
      bank1_tag_valid <= 1'b0;
      res_tag_valid   <= 1'b0;
    end else if (clear) begin
      bank0_tag_valid <= 1'b0;
      bank1_tag_valid <= 1'b0;
      res_tag_valid   <= 1'b0;
    end else begin
      if (bank0_rd) begin
        bank0_tag       <= bank0_rd_addr;
        bank0_tag_valid <= 1'b1;
      end else if (of_wr && (bank0_tag == of_addr)) begin
        bank0_tag_valid <= 1'b0;
      end
      if (bank1_rd) begin
        bank1_tag       <= bank1_rd_addr;
        bank1_tag_valid <= 1'b1;
      end else if (of_wr && (bank1_tag == of_addr)) begin
        bank1_tag_valid <= 1'b0;
      end
      if (res_rd) begin
        res_tag       <= res_rd_addr;
        res_tag_valid <= 1'b1;
      end else if (rs_wr && (res_tag == rs_addr)) begin
        res_tag_valid <= 1'b0;
      end
    end
  end

  // RAMS
  // Each RAM holds its last read word, so a tag hit is served from there.
  wire [WORD_W-1:0] bank0_rdata;
  wire [WORD_W-1:0] bank1_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ RES_W-1:0] res_rdata;  // bits 511:476 of a residual beat are ignored
  /* verilator lint_on UNUSEDSIGNAL */

  prs_ram_sp_keep #(
      .DEPTH (OFS_DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(OFS_AW)
  ) u_ofs_bank0 (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (bank0_rd || of_wr),
      .we   (of_wr),
      .addr (of_wr ? of_addr : bank0_rd_addr),
      .wdata(of_data[WORD_W-1:0]),
      .rdata(bank0_rdata)
  );

  prs_ram_sp_keep #(
      .DEPTH (OFS_DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(OFS_AW)
  ) u_ofs_bank1 (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (bank1_rd || of_wr),
      .we   (of_wr),
      .addr (of_wr ? of_addr : bank1_rd_addr),
      .wdata(of_data[2*WORD_W-1:WORD_W]),
      .rdata(bank1_rdata)
  );

  prs_ram_sp_keep #(
      .DEPTH (RES_DEPTH),
      .WIDTH (RES_W),
      .ADDR_W(RES_AW)
  ) u_res (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (res_rd || rs_wr),
      .we   (rs_wr),
      .addr (rs_wr ? rs_addr : res_rd_addr),
      .wdata(rs_data),
      .rdata(res_rdata)
  );

  // SELECT
  reg first_odd_s1;
  reg [4:0] byte_s1;
  reg [2:0] slot_s1;

  always @(posedge clk) begin
    if (rd_valid) begin
      first_odd_s1 <= first_word[0];
      byte_s1      <= rd_base[4:0];
      slot_s1      <= rd_slot;
    end
  end

  wire [2*WORD_W-1:0] window = first_odd_s1 ? {bank0_rdata, bank1_rdata} : {bank1_rdata, bank0_rdata};
  assign rd_offsets_s1 = window[{1'b0, byte_s1, 3'b000}+:24];

  // Slot 7 never occurs, because a beat holds seven rows.
  reg [ROW_W-1:0] row;

  always @(*) begin
    case (slot_s1)
      3'd0: row = res_rdata[0*ROW_W+:ROW_W];
      3'd1: row = res_rdata[1*ROW_W+:ROW_W];
      3'd2: row = res_rdata[2*ROW_W+:ROW_W];
      3'd3: row = res_rdata[3*ROW_W+:ROW_W];
      3'd4: row = res_rdata[4*ROW_W+:ROW_W];
      3'd5: row = res_rdata[5*ROW_W+:ROW_W];
      default: row = res_rdata[6*ROW_W+:ROW_W];
    endcase
  end

  assign rd_row_s1 = row;

endmodule
