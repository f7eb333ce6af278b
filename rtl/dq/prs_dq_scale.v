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

  // BANKS
  // Sixteen scales to a word and 64 words to a slot. The four slots take the
  // lower half of each 256-word bank, so the region's top bit is zero.
  prs_entry_store #(
      .WORD_W  (PRS_BEAT_W / 2),
      .ENTRY_W (16),
      .ENTRIES (SPANS),
      .INDEX_W (6),
      .REGION_W(3)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_region ({1'b0, wr_slot}),
      .wr_beat   (wr_beat),
      .wr_data   (wr_data),
      .rd_valid  (rd_en),
      .rd_need   (1'b1),
      .rd_region ({1'b0, rd_slot}),
      .rd_base   (rd_base),
      .rd_entries(rd_scales)
  );

endmodule
