// Gearbox from decoded weight beats to lane rows.
module prs_dec_gearbox (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ready,
    in_groups,
    in_first,
    in_pack,
    in_group_count,
    in_packed,
    in_rows,
    lr_valid,
    lr_ready,
    lr_data,
    lr_tile_end,
    beat_count,
    in_tile,
    head_first,
    out_count
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  output wire in_ready;
  input wire [PRS_LROW_W-1:0] in_groups;
  input wire in_first;  // first weight beat of a tile
  input wire [1:0] in_pack;
  input wire [6:0] in_group_count;  // G of the tile
  input wire in_packed;
  input wire [8:0] in_rows;
  output wire lr_valid;
  input wire lr_ready;
  output wire [PRS_LROW_W-1:0] lr_data;
  output wire lr_tile_end;  // last lane row of a tile
  output reg [2:0] beat_count;
  output reg in_tile;
  output wire head_first;  // head beat opens a tile
  output wire [1:0] out_count;

  localparam integer DEPTH = 4;
  localparam [2:0] DEPTH_COUNT = 3'd4;
  localparam integer GW = PRS_GROUP_W;
  localparam integer WINDOW_GROUPS = 2 * PRS_SLICE_GROUPS;  // 192
  localparam integer VIEW_GROUPS = 127;  // groups 0..126 after the coarse offset
  localparam integer COARSE_GROUPS = 47;  // 32 lanes plus a fine shift of up to 15
  localparam integer THIRDS = 3;

  // BEAT STORE
  reg  [PRS_LROW_W-1:0] beat_mem                    [0:DEPTH-1];
  reg  [           1:0] pack_mem                    [0:DEPTH-1];
  reg  [           6:0] group_mem                   [0:DEPTH-1];
  reg  [           6:0] group2_mem                  [0:DEPTH-1];
  reg  [           6:0] need_mem                    [0:DEPTH-1];
  reg                   packed_mem                  [0:DEPTH-1];
  reg  [           8:0] rows_mem                    [0:DEPTH-1];
  reg                   first_mem                   [0:DEPTH-1];

  reg  [           1:0] wr_ptr;
  reg  [           1:0] rd_ptr;

  // EXTRACTION STATE
  reg  [           8:0] rows_left;
  reg  [           6:0] offset;

  wire                  push = in_valid && in_ready;

  assign in_ready = (beat_count != DEPTH_COUNT);

  always @(posedge clk) begin
    if (push) begin
      beat_mem[wr_ptr] <= in_groups;
      pack_mem[wr_ptr] <= in_pack;
      group_mem[wr_ptr] <= in_group_count;
      group2_mem[wr_ptr] <= {in_group_count[5:0], 1'b0};
      need_mem[wr_ptr] <= in_packed ? in_group_count + {in_group_count[5:0], 1'b0} : in_group_count;
      packed_mem[wr_ptr] <= in_packed;
      rows_mem[wr_ptr] <= in_rows;
      first_mem[wr_ptr] <= in_first;
    end
  end

  // HEAD TILE PARAMETERS
  assign head_first = first_mem[rd_ptr];

  wire [1:0] head_pack = pack_mem[rd_ptr];
  wire [6:0] head_groups = group_mem[rd_ptr];
  wire [6:0] head_groups2 = group2_mem[rd_ptr];
  wire [6:0] head_need = need_mem[rd_ptr];
  wire head_packed = packed_mem[rd_ptr];
  wire [8:0] rows_now = in_tile ? rows_left : rows_mem[rd_ptr];

  reg [7:0] beat_groups;
  reg [7:0] beat_groups2;

  always @(*) begin
    case (head_pack)
      PRS_PACK_2BIT: begin
        beat_groups  = 8'd64;
        beat_groups2 = 8'd128;
      end
      PRS_PACK_5T: begin
        beat_groups  = 8'd80;
        beat_groups2 = 8'd160;
      end
      default: begin
        beat_groups  = 8'd96;
        beat_groups2 = 8'd192;
      end
    endcase
  end

  // NEXT LANE ROW
  wire [1:0] lr_rows = !head_packed ? 2'd1 : (rows_now >= 9'd3) ? 2'd3 : rows_now[1:0];
  wire [6:0] need = !head_packed ? head_groups :
                    (lr_rows == 2'd3) ? head_need :
                    (lr_rows == 2'd2) ? head_groups2 : head_groups;
  wire [7:0] end_pos = {1'b0, offset} + {1'b0, need};
  wire tile_done = (rows_now == {7'd0, lr_rows});
  wire [1:0] beats_needed = (end_pos > beat_groups2) ? 2'd3 : (end_pos > beat_groups) ? 2'd2 : 2'd1;
  wire [1:0] beats_whole = (end_pos >= beat_groups2) ? 2'd2 : (end_pos >= beat_groups) ? 2'd1 : 2'd0;
  wire [1:0] beats_freed = tile_done ? beats_needed : beats_whole;
  wire [6:0] past_two = end_pos[6:0] - beat_groups2[6:0];
  wire [6:0] past_one = end_pos[6:0] - beat_groups[6:0];
  wire [6:0] offset_after = (beats_whole == 2'd2) ? past_two :
                            (beats_whole == 2'd1) ? past_one : end_pos[6:0];

  reg g1_valid;
  reg g2_valid;
  wire out_ready;
  wire advance2 = !g2_valid || out_ready;
  wire advance1 = !g1_valid || advance2;
  wire fire = advance1 && (beat_count >= {1'b0, beats_needed});
  wire [2:0] freed = fire ? {1'b0, beats_freed} : 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= 2'd0;
      rd_ptr     <= 2'd0;
      beat_count <= 3'd0;
      in_tile    <= 1'b0;
      rows_left  <= 9'd0;
      offset     <= 7'd0;
    end else if (clear) begin
      wr_ptr     <= 2'd0;
      rd_ptr     <= 2'd0;
      beat_count <= 3'd0;
      in_tile    <= 1'b0;
      rows_left  <= 9'd0;
      offset     <= 7'd0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 2'd1;
      end
      rd_ptr     <= rd_ptr + freed[1:0];
      beat_count <= beat_count + {2'd0, push} - freed;
      if (fire) begin
        in_tile   <= !tile_done;
        rows_left <= rows_now - {7'd0, lr_rows};
        offset    <= tile_done ? 7'd0 : offset_after;
      end
    end
  end

  // WINDOW OF THREE BEATS
  wire [PRS_LROW_W-1:0] entry0 = beat_mem[rd_ptr];
  wire [PRS_LROW_W-1:0] entry1 = beat_mem[rd_ptr+2'd1];
  wire [64*GW-1:0] entry2 = beat_mem[rd_ptr+2'd2][64*GW-1:0];
  reg [WINDOW_GROUPS*GW-1:0] window;

  always @(*) begin
    case (head_pack)
      PRS_PACK_2BIT: window = {entry2[64*GW-1:0], entry1[64*GW-1:0], entry0[64*GW-1:0]};
      PRS_PACK_5T: window = {entry2[32*GW-1:0], entry1[80*GW-1:0], entry0[80*GW-1:0]};
      default: window = {entry1, entry0};
    endcase
  end

  // COARSE OFFSET, STEPS OF 64 AND 32 GROUPS
  // Every shifter stage is written full width, and the next stage reads only the groups it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOW_GROUPS*GW-1:0] step64 = offset[6] ? {{64 * GW{1'b0}}, window[WINDOW_GROUPS*GW-1:64*GW]} : window;
  wire [WINDOW_GROUPS*GW-1:0] step32 = offset[5] ? {{32 * GW{1'b0}}, step64[WINDOW_GROUPS*GW-1:32*GW]} : step64;

  // THIRD OFFSETS AND LANE MASK
  wire [6:0] third1_base = head_packed ? head_groups : 7'd32;
  wire [6:0] third2_base = head_packed ? head_groups2 : 7'd64;
  wire [3*7-1:0] amounts = {
    {2'd0, offset[4:0]} + third2_base, {2'd0, offset[4:0]} + third1_base, {2'd0, offset[4:0]}
  };
  reg [PRS_SLICE_GROUPS-1:0] lane_mask;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < PRS_SLICE_GROUPS; lane = lane + 1) begin
      if (head_packed) begin
        lane_mask[lane] = ((lane % 32) < head_groups) && ((lane / 32) < lr_rows);
      end else begin
        lane_mask[lane] = (lane < head_groups);
      end
    end
  end

  // STAGE 1
  reg [VIEW_GROUPS*GW-1:0] view_s1;
  reg [3*7-1:0] amounts_s1;
  reg [PRS_SLICE_GROUPS-1:0] mask_s1;
  reg tile_end_s1;

  // The wide stage registers load on every advance, so the extract decision only drives the valid bits.
  always @(posedge clk) begin
    if (advance1) begin
      view_s1     <= step32[VIEW_GROUPS*GW-1:0];
      amounts_s1  <= amounts;
      mask_s1     <= lane_mask;
      tile_end_s1 <= tile_done;
    end
  end

  // STAGE 2, COARSE SHIFT PER THIRD IN STEPS OF 64, 32 AND 16
  localparam integer PAD_GROUPS = 192;
  wire [PAD_GROUPS*GW-1:0] view_pad = {{(PAD_GROUPS - VIEW_GROUPS) * GW{1'b0}}, view_s1};
  wire [THIRDS*COARSE_GROUPS*GW-1:0] coarse;

  genvar t;
  generate
    for (t = 0; t < THIRDS; t = t + 1) begin : g_coarse
      wire [2:0] amount = amounts_s1[7*t+4+:3];
      wire [PAD_GROUPS*GW-1:0] by64 = amount[2] ? {{64 * GW{1'b0}}, view_pad[PAD_GROUPS*GW-1:64*GW]} : view_pad;
      wire [PAD_GROUPS*GW-1:0] by32 = amount[1] ? {{32 * GW{1'b0}}, by64[PAD_GROUPS*GW-1:32*GW]} : by64;
      wire [PAD_GROUPS*GW-1:0] by16 = amount[0] ? {{16 * GW{1'b0}}, by32[PAD_GROUPS*GW-1:16*GW]} : by32;
      assign coarse[COARSE_GROUPS*GW*t+:COARSE_GROUPS*GW] = by16[COARSE_GROUPS*GW-1:0];
    end
  endgenerate

  reg [THIRDS*COARSE_GROUPS*GW-1:0] coarse_s2;
  reg [THIRDS*4-1:0] fine_s2;
  reg [PRS_SLICE_GROUPS-1:0] mask_s2;
  reg tile_end_s2;

  always @(posedge clk) begin
    if (advance2) begin
      coarse_s2   <= coarse;
      fine_s2     <= {amounts_s1[17:14], amounts_s1[10:7], amounts_s1[3:0]};
      mask_s2     <= mask_s1;
      tile_end_s2 <= tile_end_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else if (clear) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else begin
      if (advance1) begin
        g1_valid <= fire;
      end
      if (advance2) begin
        g2_valid <= g1_valid;
      end
    end
  end

  // STAGE 3, FINE SHIFT IN STEPS OF 8, 4, 2 AND 1, THEN MASK
  wire [PRS_LROW_W-1:0] lane_row;

  generate
    for (t = 0; t < THIRDS; t = t + 1) begin : g_fine
      localparam integer CW = COARSE_GROUPS * GW;
      wire [3:0] amount = fine_s2[4*t+:4];
      wire [CW-1:0] src = coarse_s2[CW*t+:CW];
      wire [CW-1:0] by8 = amount[3] ? {{8 * GW{1'b0}}, src[CW-1:8*GW]} : src;
      wire [CW-1:0] by4 = amount[2] ? {{4 * GW{1'b0}}, by8[CW-1:4*GW]} : by8;
      wire [CW-1:0] by2 = amount[1] ? {{2 * GW{1'b0}}, by4[CW-1:2*GW]} : by4;
      wire [CW-1:0] by1 = amount[0] ? {{GW{1'b0}}, by2[CW-1:GW]} : by2;
      genvar g;
      for (g = 0; g < 32; g = g + 1) begin : g_lane
        assign lane_row[GW*(32*t+g)+:GW] = mask_s2[32*t+g] ? by1[GW*g+:GW] : {GW{1'b0}};
      end
    end
  endgenerate

  /* verilator lint_on UNUSEDSIGNAL */

  // LANE ROW OUTPUT
  prs_fifo #(
      .WIDTH(PRS_LROW_W + 1),
      .DEPTH(2),
      .CNT_W(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (g2_valid),
      .in_ready (out_ready),
      .in_data  ({tile_end_s2, lane_row}),
      .out_valid(lr_valid),
      .out_ready(lr_ready),
      .out_data ({lr_tile_end, lr_data}),
      .count    (out_count)
  );

endmodule
