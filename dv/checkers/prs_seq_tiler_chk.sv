// Bound checker of the tile command generator.
module prs_seq_tiler_chk #(
    parameter integer TC_W    = 102,
    parameter integer USERS   = 4,
    parameter integer DEPTH   = 8,
    parameter integer PTR_W   = 3,
    parameter integer COUNT_W = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     flush,
    input wire                     push,
    input wire                     all_ready,
    input wire [         TC_W-1:0] tile_out,
    input wire [        PTR_W-1:0] write_ptr,
    input wire [  USERS*PTR_W-1:0] user_read,
    input wire [USERS*COUNT_W-1:0] user_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REFERENCE FIELDS
  // Plain division is fine here, because the checker is never synthesized.
  wire    [8:0] rows = tile_out[PRS_TC_ROWS+:9];
  wire    [8:0] kw = tile_out[PRS_TC_KW+:9];
  wire    [6:0] slice = tile_out[PRS_TC_SLICE+:7];
  wire    [1:0] pack = tile_out[PRS_TC_PACK+:2];
  wire    [1:0] smode = tile_out[PRS_TC_SMODE+:2];
  wire          rb_last = tile_out[PRS_TC_RB_LAST];
  wire          job_first = tile_out[PRS_TC_JOB_FIRST];

  integer       groups;
  integer       scale_groups;
  integer       gpb;
  integer       entries;
  always @(*) begin
    groups       = (int'(kw) + 3) / 4;
    scale_groups = (int'(kw) + 127) / 128;
    gpb          = (pack == PRS_PACK_2BIT) ? 64 : (pack == PRS_PACK_5T) ? 80 : 96;
    case (smode)
      PRS_SCALE_TENSOR: entries = job_first ? 1 : 0;
      PRS_SCALE_ROW:    entries = rb_last ? int'(rows) : 0;
      default:          entries = int'(rows) * scale_groups;
    endcase
  end

  // QUEUES
  a_push_all :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> all_ready);

  // Every queue reads the shared store behind the one write pointer, so its
  // read pointer plus its level lands on the write pointer, and no level
  // passes the depth. Otherwise a tile would be overwritten before a slow
  // consumer took it.
  genvar user;
  generate
    for (user = 0; user < USERS; user = user + 1) begin : g_user
      wire [COUNT_W-1:0] count = user_count[user*COUNT_W+:COUNT_W];
      wire [PTR_W-1:0] read_ptr = user_read[user*PTR_W+:PTR_W];
      wire [COUNT_W-1:0] reach = {1'b0, read_ptr} + count;

      a_level_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH[COUNT_W-1:0]);

      a_level_meets_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (reach % DEPTH[COUNT_W-1:0]) == {1'b0, write_ptr});
    end
  endgenerate

  // TILE FIELDS
  a_shape :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (rows >= 1) && (rows <= 256) && (kw >= 1) && (kw <= 384) && (pack <= 2) && (smode <= 2) &&
               (tile_out[PRS_TC_K0+:15] == slice * 384) &&
               (tile_out[PRS_TC_RB_FIRST] == (slice == 0)) &&
               (!tile_out[PRS_TC_JOB_FIRST] || (tile_out[PRS_TC_RB+:8] == 0 && slice == 0)));

  a_groups :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (int'(tile_out[PRS_TC_GROUPS+:7]) == groups) && (tile_out[PRS_TC_PACKED] == (groups <= 32)));

  a_lrows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (int'(tile_out[PRS_TC_LROWS+:9]) == ((groups <= 32) ? (int'(rows) + 2) / 3 : int'(rows))));

  a_weight_beats :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (int'(tile_out[PRS_TC_WT_BEATS+:9]) == (int'(rows) * groups + gpb - 1) / gpb));

  a_scale_beats :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (int'(tile_out[PRS_TC_MS_BEATS+:5]) == (entries + 31) / 32));

  a_offset_beats :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> ((tile_out[PRS_TC_MO_BEATS+:4] == 0) || (int'(tile_out[PRS_TC_MO_BEATS+:4]) == (entries + 63) / 64)));

  // The tile calculator's reciprocals are exact for these shapes only.
  a_shape_range :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> (rows != 9'd0) && (int'(rows) <= 256) && (kw != 9'd0) && (int'(kw) <= 384));

  a_residual_beats :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> ((tile_out[PRS_TC_MR_BEATS+:6] == 0) || (int'(tile_out[PRS_TC_MR_BEATS+:6]) == (int'(rows) + 6) / 7)));

endmodule

bind prs_seq_tiler prs_seq_tiler_chk #(
    .TC_W   (TC_W),
    .USERS  (USERS),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_prs_seq_tiler_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push      (push),
    .all_ready (all_ready),
    .tile_out  (tile_out),
    .write_ptr (write_ptr),
    .user_read (user_read),
    .user_count(user_count)
);
