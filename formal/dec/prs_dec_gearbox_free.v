// Gearbox stand-in for the decoder proof, ready on any cycle and no lane rows.
module prs_dec_gearbox #(
    parameter integer LANES = 96
) (
    clk,
    rst_n,
    clear,
    in_push,
    in_ready,
    in_groups,
    in_count,
    in_first,
    in_group_count,
    in_packed,
    in_rows,
    lr_valid,
    lr_ready,
    lr_data,
    lr_tile_end,
    skid_valid,
    queue_count,
    tile_count,
    sub_row
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_push;
  output wire in_ready;
  input wire [LANES*PRS_GROUP_W-1:0] in_groups;
  input wire [8:0] in_count;
  input wire in_first;
  input wire [6:0] in_group_count;
  input wire in_packed;
  input wire [8:0] in_rows;
  output wire lr_valid;
  input wire lr_ready;
  output wire [PRS_LROW_W-1:0] lr_data;
  output wire lr_tile_end;
  output wire skid_valid;
  output wire [8:0] queue_count;
  output wire [1:0] tile_count;
  output wire [1:0] sub_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // Left undriven on purpose: the proof flow makes it a free input, so the
  // decoder meets every pattern of ready that the gearbox could show.
  wire free_ready;

  assign in_ready    = free_ready;
  assign lr_valid    = 1'b0;
  assign lr_data     = {PRS_LROW_W{1'b0}};
  assign lr_tile_end = 1'b0;
  assign skid_valid  = 1'b0;
  assign queue_count = 9'd0;
  assign tile_count  = 2'd0;
  assign sub_row     = 2'd0;

endmodule
