// Descriptor field checks and job record assembly.
module prs_seq_check #(
    parameter integer BUILD_R = 0,
    parameter integer ADDR_W  = 40,
    parameter integer JI_W    = 309
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // DESCRIPTOR BEAT
    input wire              desc_valid,
    input wire [     511:0] desc_data,
    input wire [       1:0] desc_resp,
    input wire [ADDR_W-1:0] desc_addr,
    input wire [      15:0] desc_index,

    // RESULT
    output reg [  JI_W-1:0] desc_info,
    output reg              out_valid,
    output reg [       7:0] out_code,
    output reg [ADDR_W-1:0] out_loc
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  // verilator lint_on UNUSEDPARAM

  // FIELDS
  wire [7:0] batch = desc_data[7:0];
  wire [7:0] packing = desc_data[15:8];
  wire [7:0] scale = desc_data[23:16];
  wire [7:0] flags = desc_data[31:24];
  wire [31:0] rows = desc_data[63:32];
  wire [31:0] cols = desc_data[95:64];
  wire [31:0] tag = desc_data[127:96];
  wire [63:0] w_addr = desc_data[191:128];
  wire [31:0] w_len = desc_data[223:192];
  wire [31:0] reserved_lo = desc_data[255:224];
  wire [63:0] x_addr = desc_data[319:256];
  wire [31:0] x_stride = desc_data[351:320];
  wire [31:0] y_stride = desc_data[383:352];
  wire [63:0] y_addr = desc_data[447:384];
  wire [63:0] reserved_hi = desc_data[511:448];

  // STRIDE LIMITS
  // Two bytes per element rounded up to a whole beat.
  wire [17:0] x_need = ({1'b0, cols[15:0], 1'b0} + 18'd63) & ~18'd63;
  wire [18:0] y_need = ({1'b0, rows[16:0], 1'b0} + 19'd63) & ~19'd63;
  wire [19:0] batch_cols = batch[3:0] * cols[15:0];

  wire addr_high_w = (w_addr[63:ADDR_W] != {(64 - ADDR_W) {1'b0}});
  wire addr_high_x = (x_addr[63:ADDR_W] != {(64 - ADDR_W) {1'b0}});
  wire addr_high_y = (y_addr[63:ADDR_W] != {(64 - ADDR_W) {1'b0}});
  wire read_bad = (desc_resp == PRS_RESP_SLVERR) || (desc_resp == PRS_RESP_DECERR);
  wire model_bad = (BUILD_R == 0) && (flags[PRS_FLAG_AFFINE] || flags[PRS_FLAG_RESIDUALS]);

  // JOB RECORD
  // The slot takes the record straight from the beat. Legal addresses,
  // lengths and strides are whole beats, and a job that fails its checks never
  // runs, so their low six bits are not kept.
  always @(*) begin
    desc_info                            = {JI_W{1'b0}};
    desc_info[PRS_JI_BATCH+:4]           = batch[3:0];
    desc_info[PRS_JI_N+:17]              = rows[16:0];
    desc_info[PRS_JI_K+:16]              = cols[15:0];
    desc_info[PRS_JI_PACK+:2]            = packing[1:0];
    desc_info[PRS_JI_SMODE+:2]           = scale[1:0];
    desc_info[PRS_JI_FLAGS+:4]           = flags[3:0];
    desc_info[PRS_JI_W_ADDR+6+:ADDR_W-6] = w_addr[ADDR_W-1:6];
    desc_info[PRS_JI_W_LEN+6+:26]        = w_len[31:6];
    desc_info[PRS_JI_X_ADDR+6+:ADDR_W-6] = x_addr[ADDR_W-1:6];
    desc_info[PRS_JI_X_STRIDE+6+:26]     = x_stride[31:6];
    desc_info[PRS_JI_Y_ADDR+6+:ADDR_W-6] = y_addr[ADDR_W-1:6];
    desc_info[PRS_JI_Y_STRIDE+6+:26]     = y_stride[31:6];
    desc_info[PRS_JI_TAG+:32]            = read_bad ? 32'd0 : tag;
    desc_info[PRS_JI_INDEX+:16]          = desc_index;
  end

  // STAGE 1: FIELD FAILURES
  reg fail_read_s1;
  reg fail_batch_s1;
  reg fail_packing_s1;
  reg fail_scale_s1;
  reg fail_flags_s1;
  reg fail_n_s1;
  reg fail_k_s1;
  reg fail_bk_s1;
  reg fail_w_addr_s1;
  reg fail_w_len_s1;
  reg fail_rsvd_lo_s1;
  reg fail_x_addr_s1;
  reg fail_x_stride_s1;
  reg fail_y_stride_s1;
  reg fail_y_addr_s1;
  reg fail_rsvd_hi_s1;
  reg valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= desc_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (desc_valid) begin
      fail_read_s1 <= read_bad;
      fail_batch_s1 <= (batch == 8'd0) || (batch > PRS_MAX_BATCH[7:0]);
      fail_packing_s1 <= (packing > {6'd0, PRS_PACK_3OF4});
      fail_scale_s1 <= (scale > {6'd0, PRS_SCALE_GROUP});
      fail_flags_s1 <= (flags[7:4] != 4'd0) || model_bad;
      fail_n_s1 <= (rows == 32'd0) || (rows > 32'd65536);
      fail_k_s1 <= (cols < 32'd128) || (cols > 32'd32768);
      fail_bk_s1 <= (batch_cols > 20'd65536);
      fail_w_addr_s1 <= (w_addr[5:0] != 6'd0) || addr_high_w;
      fail_w_len_s1 <= (w_len == 32'd0) || (w_len[5:0] != 6'd0);
      fail_rsvd_lo_s1 <= (reserved_lo != 32'd0);
      fail_x_addr_s1 <= (x_addr[5:0] != 6'd0) || addr_high_x;
      fail_x_stride_s1 <= (x_stride[5:0] != 6'd0) || ((batch > 8'd1) && (x_stride < {14'd0, x_need}));
      fail_y_stride_s1 <= (y_stride[5:0] != 6'd0) || ((batch > 8'd1) && (y_stride < {13'd0, y_need}));
      fail_y_addr_s1 <= (y_addr[5:0] != 6'd0) || addr_high_y;
      fail_rsvd_hi_s1 <= (reserved_hi != 64'd0);
    end
  end

  // STAGE 2: FIRST FAILING FIELD
  reg [7:0] code_s1;
  reg [5:0] offset_s1;

  always @(*) begin
    code_s1   = PRS_ERR_NONE;
    offset_s1 = 6'd0;
    if (fail_batch_s1) begin
      code_s1   = PRS_ERR_BATCH;
      offset_s1 = PRS_DESC_BATCH;
    end else if (fail_packing_s1) begin
      code_s1   = PRS_ERR_PACKING;
      offset_s1 = PRS_DESC_PACKING;
    end else if (fail_scale_s1) begin
      code_s1   = PRS_ERR_SCALE;
      offset_s1 = PRS_DESC_SCALE;
    end else if (fail_flags_s1) begin
      code_s1   = PRS_ERR_FLAGS;
      offset_s1 = PRS_DESC_FLAGS;
    end else if (fail_n_s1) begin
      code_s1   = PRS_ERR_N;
      offset_s1 = PRS_DESC_N;
    end else if (fail_k_s1) begin
      code_s1   = PRS_ERR_K;
      offset_s1 = PRS_DESC_K;
    end else if (fail_bk_s1) begin
      code_s1   = PRS_ERR_BK;
      offset_s1 = PRS_DESC_K;
    end else if (fail_w_addr_s1) begin
      code_s1   = PRS_ERR_W_ADDR;
      offset_s1 = PRS_DESC_W_ADDR;
    end else if (fail_w_len_s1) begin
      code_s1   = PRS_ERR_W_LEN;
      offset_s1 = PRS_DESC_W_LEN;
    end else if (fail_rsvd_lo_s1) begin
      code_s1   = PRS_ERR_RESERVED;
      offset_s1 = PRS_DESC_RSVD0;
    end else if (fail_x_addr_s1) begin
      code_s1   = PRS_ERR_X_ADDR;
      offset_s1 = PRS_DESC_X_ADDR;
    end else if (fail_x_stride_s1) begin
      code_s1   = PRS_ERR_X_STRIDE;
      offset_s1 = PRS_DESC_X_STRIDE;
    end else if (fail_y_stride_s1) begin
      code_s1   = PRS_ERR_Y_STRIDE;
      offset_s1 = PRS_DESC_Y_STRIDE;
    end else if (fail_y_addr_s1) begin
      code_s1   = PRS_ERR_Y_ADDR;
      offset_s1 = PRS_DESC_Y_ADDR;
    end else if (fail_rsvd_hi_s1) begin
      code_s1   = PRS_ERR_RESERVED;
      offset_s1 = PRS_DESC_RSVD1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1 && !flush;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      if (fail_read_s1) begin
        out_code <= PRS_ERR_DESC_READ;
        out_loc  <= desc_addr;
      end else begin
        out_code <= code_s1;
        out_loc  <= {{(ADDR_W - 6) {1'b0}}, offset_s1};
      end
    end
  end

endmodule
