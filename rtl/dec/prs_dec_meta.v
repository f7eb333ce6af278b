// Scale and residual checks on one metadata beat.
module prs_dec_meta #(
    parameter integer BUILD_R = 0
) (
    beat,
    is_scale,
    is_resid,
    scale_valid,
    row_valid,
    bad_byte,
    nan_byte
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Only exponents and residual entries are checked, and build D reads no residual row.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PRS_BEAT_W-1:0] beat;
  input wire is_scale;
  input wire is_resid;
  input wire [31:0] scale_valid;  // entries before the sub-part end
  input wire [6:0] row_valid;  // residual rows before the sub-part end
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [PRS_BEAT_BYTES-1:0] bad_byte;
  output wire [PRS_BEAT_BYTES-1:0] nan_byte;  // bad entry has an index below 384

  localparam integer SCALES_PER_BEAT = 32;
  localparam integer RES_ROWS_PER_BEAT = 7;
  localparam integer RES_ROW_W = 68;
  localparam integer RES_ENTRY_W = 17;
  localparam [8:0] RES_INDEX_LIMIT = 9'd384;
  localparam [6:0] E4M3_NAN = 7'h7F;

  function automatic holds_entry(input integer byte_index);
    integer row;
    integer entry;
    begin
      holds_entry = 1'b0;
      for (row = 0; row < RES_ROWS_PER_BEAT; row = row + 1) begin
        for (entry = 0; entry < 4; entry = entry + 1) begin
          if ((RES_ROW_W * row + RES_ENTRY_W * entry) / 8 == byte_index) begin
            holds_entry = 1'b1;
          end
        end
      end
    end
  endfunction

  genvar i;
  genvar m;
  genvar e;

  // SCALES
  wire [PRS_BEAT_BYTES-1:0] scale_bad;

  generate
    for (i = 0; i < SCALES_PER_BEAT; i = i + 1) begin : g_scale
      assign scale_bad[2*i]   = scale_valid[i] && (&beat[16*i+7+:8]);
      assign scale_bad[2*i+1] = 1'b0;
    end
  endgenerate

  // RESIDUALS
  wire [PRS_BEAT_BYTES-1:0] res_bad;
  wire [PRS_BEAT_BYTES-1:0] res_nan;

  generate
    if (BUILD_R != 0) begin : g_res
      wire [PRS_BEAT_BYTES-1:0] hit;
      wire [PRS_BEAT_BYTES-1:0] hit_nan;

      for (m = 0; m < RES_ROWS_PER_BEAT; m = m + 1) begin : g_row
        for (e = 0; e < 4; e = e + 1) begin : g_entry
          localparam integer BASE = RES_ROW_W * m + RES_ENTRY_W * e;
          wire [8:0] index = beat[BASE+:9];
          wire [7:0] value = beat[BASE+9+:8];
          wire index_bad = (index >= RES_INDEX_LIMIT);
          wire value_nan = (value[6:0] == E4M3_NAN);
          wire live = row_valid[m] && (value != 8'h00);
          assign hit[BASE/8] = live && (index_bad || value_nan);
          assign hit_nan[BASE/8] = !index_bad;
        end
      end

      // Bytes that hold no entry's bit 0.
      for (i = 0; i < PRS_BEAT_BYTES; i = i + 1) begin : g_fill
        if (!holds_entry(i)) begin : g_none
          assign hit[i] = 1'b0;
          assign hit_nan[i] = 1'b0;
        end
      end

      assign res_bad = hit;
      assign res_nan = hit_nan;
    end else begin : g_no_res
      assign res_bad = {PRS_BEAT_BYTES{1'b0}};
      assign res_nan = {PRS_BEAT_BYTES{1'b0}};
    end
  endgenerate

  assign bad_byte = is_scale ? scale_bad : is_resid ? res_bad : {PRS_BEAT_BYTES{1'b0}};
  assign nan_byte = res_nan;

endmodule
