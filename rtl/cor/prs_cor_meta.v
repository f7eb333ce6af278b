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

  // OFFSETS
  // Thirty-two offsets to a word, so the three of a lane row may straddle two
  // words. Even words sit in one bank and odd words in the other.
  prs_entry_store #(
      .WORD_W  (WORD_W),
      .ENTRY_W (8),
      .ENTRIES (3),
      .INDEX_W (5),
      .REGION_W(1)
  ) u_ofs (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .wr_valid  (of_valid),
      .wr_ready  (of_ready),
      .wr_region (of_half),
      .wr_beat   (of_beat),
      .wr_data   (of_data),
      .rd_valid  (rd_valid),
      .rd_need   (rd_ofs),
      .rd_region (rd_half),
      .rd_base   (rd_base),
      .rd_entries(rd_offsets_s1)
  );

  // RESIDUAL TAG
  // The read word is kept in flops, so a read is skipped when the tag shows
  // the word is already there. Writes take the skipped cycles.
  wire [RES_AW-1:0] res_rd_addr = {rd_half, rd_beat};
  wire [RES_AW-1:0] rs_addr = {rs_half, rs_beat};
  reg [RES_AW-1:0] res_tag;
  reg res_tag_valid;

  wire res_req = rd_valid && rd_res;
  wire res_rd = res_req && !(res_tag_valid && (res_tag == res_rd_addr));

  assign rs_ready = !res_rd;

  wire rs_wr = rs_valid && rs_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tag       <= {RES_AW{1'b0}};
      res_tag_valid <= 1'b0;
    end else if (clear) begin
      res_tag_valid <= 1'b0;
    end else begin
      if (res_rd) begin
        res_tag       <= res_rd_addr;
        res_tag_valid <= 1'b1;
      end else if (rs_wr && (res_tag == rs_addr)) begin
        res_tag_valid <= 1'b0;
      end
    end
  end

  // RESIDUAL RAM
  // It holds its last read word, so a tag hit is served from there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RES_W-1:0] res_rdata;  // bits 511:476 of a residual beat are ignored
  /* verilator lint_on UNUSEDSIGNAL */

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

  // ROW SELECT
  reg [2:0] slot_s1;

  always @(posedge clk) begin
    if (rd_valid) begin
      slot_s1 <= rd_slot;
    end
  end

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
