// Dequantize datapath: scale lookup, products, compensated group sums and BF16 rounding.
module prs_dq_fp #(
    parameter integer BUILD_R = 0,
    parameter integer ACC_W   = 32,
    parameter integer FRAC_W  = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    // operations
    input  wire               op_valid,
    output wire               op_ready,
    input  wire               op_end,
    input  wire               op_block_end,
    input  wire               op_group,
    input  wire               op_tensor,
    input  wire               op_first,
    input  wire               op_last,
    input  wire               op_word_last,
    input  wire               op_par,
    input  wire               op_half,
    input  wire [        2:0] op_token,
    input  wire [        7:0] op_row,
    input  wire [        2:0] op_mask,
    input  wire [3*ACC_W-1:0] op_value,
    input  wire [        9:0] op_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       15:0] op_absmax,        // the sign bit is always clear
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       15:0] op_tensor_scale,
    // scale store
    output wire               sc_rd_en,
    output wire               sc_rd_half,
    output wire [        9:0] sc_rd_base,
    input  wire [       47:0] sc_rd_scales,
    // results
    output wire               res_valid,
    output wire               res_end,
    output wire               res_block_end,
    output wire               res_half,
    output wire [        2:0] res_token,
    output wire [        7:0] res_row,
    output wire [        2:0] res_mask,
    output wire [       47:0] res_value
);


  localparam integer FP_W = 37;
  localparam integer PAIR_W = 2 * FP_W;
  localparam integer ROWS_PER_WORD = 8;
  localparam integer PAIR_RAM_W = 768;
  localparam integer PAIR_RAM_DEPTH = 256;
  localparam integer WORD_W = 8;
  localparam integer IMUL_LAT = 4;
  localparam integer LOW_LAT = IMUL_LAT + 1;
  localparam integer FMUL_LAT = 3;
  localparam integer ADD_LAT = 5;
  localparam integer STEP_LAT = ((BUILD_R != 0) ? 3 : 2) * ADD_LAT;
  localparam integer CHAIN_LAT = 3 * STEP_LAT;
  localparam integer BF16_LAT = 2;
  localparam integer TAIL_LAT = ADD_LAT + FMUL_LAT + BF16_LAT;
  localparam integer ROW_LAT = FMUL_LAT + BF16_LAT;
  // Cycles from an F0 issue to the pair write at the end of the chain.
  localparam integer HAZARD_DEPTH = 2 + IMUL_LAT + CHAIN_LAT;
  // control word carried beside the datapath
  localparam integer CTRL_END = 0;
  localparam integer CTRL_BLOCK_END = 1;
  localparam integer CTRL_GROUP = 2;
  localparam integer CTRL_LAST = 3;
  localparam integer CTRL_WORD_LAST = 4;
  localparam integer CTRL_HALF = 5;
  localparam integer CTRL_TOKEN = 6;  // 3 bits
  localparam integer CTRL_ROW = 9;  // 8 bits
  localparam integer CTRL_MASK = 17;  // 3 bits
  localparam integer CTRL_W = 20;
  // RNE_24(1 / 127): significand 0x810204, exponent -7
  localparam [FP_W-1:0] INV127 = {1'b0, 12'hff9, 24'h810204};

  // F0: ISSUE REGISTER
  reg f0_valid;
  reg f0_end;
  reg f0_block_end;
  reg f0_group;
  reg f0_tensor;
  reg f0_first;
  reg f0_last;
  reg f0_word_last;
  reg f0_par;
  reg f0_half;
  reg [2:0] f0_token;
  reg [7:0] f0_row;
  reg [2:0] f0_mask;
  reg [3*ACC_W-1:0] f0_value;
  reg [9:0] f0_entry;
  reg [14:0] f0_absmax;
  reg [15:0] f0_tensor_scale;

  wire f0_fire;
  assign op_ready = ~f0_valid | f0_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_valid <= 1'b0;
    end else if (clear) begin
      f0_valid <= 1'b0;
    end else if (op_ready) begin
      f0_valid <= op_valid;
    end
  end

  always @(posedge clk) begin
    if (op_ready && op_valid) begin
      f0_end <= op_end;
      f0_block_end <= op_block_end;
      f0_group <= op_group;
      f0_tensor <= op_tensor;
      f0_first <= op_first;
      f0_last <= op_last;
      f0_word_last <= op_word_last;
      f0_par <= op_par;
      f0_half <= op_half;
      f0_token <= op_token;
      f0_row <= op_row;
      f0_mask <= op_mask;
      f0_value <= op_value;
      f0_entry <= op_entry;
      f0_absmax <= op_absmax[14:0];
      f0_tensor_scale <= op_tensor_scale;
    end
  end

  // PAIR STORE HAZARDS
  // An op of a newer tile may read a pair word only after every op of an
  // older tile that writes the same word has written it.
  wire [WORD_W-1:0] f0_word = {f0_token, f0_row[7:3]};
  wire pair_need = f0_valid & ~f0_end & f0_group & ~f0_first;
  wire f0_writes = f0_valid & ~f0_end & f0_group & ~f0_last;

  reg [HAZARD_DEPTH-1:0] hz_valid;
  reg [HAZARD_DEPTH-1:0] hz_par;
  reg [WORD_W-1:0] hz_word[0:HAZARD_DEPTH-1];

  reg hazard;
  integer h;
  always @(*) begin
    hazard = 1'b0;
    for (h = 0; h < HAZARD_DEPTH; h = h + 1) begin
      if (hz_valid[h] && hz_word[h] == f0_word && hz_par[h] != f0_par) begin
        hazard = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_valid <= {HAZARD_DEPTH{1'b0}};
    end else if (clear) begin
      hz_valid <= {HAZARD_DEPTH{1'b0}};
    end else begin
      hz_valid <= {hz_valid[HAZARD_DEPTH-2:0], f0_fire & f0_writes};
    end
  end

  integer k;
  always @(posedge clk) begin
    hz_par <= {hz_par[HAZARD_DEPTH-2:0], f0_par};
    hz_word[0] <= f0_word;
    for (k = 1; k < HAZARD_DEPTH; k = k + 1) begin
      hz_word[k] <= hz_word[k-1];
    end
  end

  // PAIR STORE PORT
  reg [WORD_W-1:0] pair_tag;
  reg pair_tag_valid;
  wire pair_wr;
  wire [WORD_W-1:0] pair_wr_addr;
  wire [PAIR_RAM_W-1:0] pair_wr_data;
  wire [PAIR_RAM_W-1:0] pair_rdata;

  wire pair_hit = pair_tag_valid & (pair_tag == f0_word);
  wire stall = pair_need & (hazard | (~pair_hit & pair_wr));
  assign f0_fire = f0_valid & ~stall;
  wire pair_rd = f0_fire & pair_need & ~pair_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_tag <= {WORD_W{1'b0}};
      pair_tag_valid <= 1'b0;
    end else if (clear) begin
      pair_tag_valid <= 1'b0;
    end else if (pair_rd) begin
      pair_tag <= f0_word;
      pair_tag_valid <= 1'b1;
    end else if (pair_wr && pair_wr_addr == pair_tag) begin
      pair_tag_valid <= 1'b0;
    end
  end

  prs_ram_sp #(
      .DEPTH (PAIR_RAM_DEPTH),
      .WIDTH (PAIR_RAM_W),
      .ADDR_W(WORD_W)
  ) u_pairs (
      .clk  (clk),
      .ce   (pair_rd | pair_wr),
      .we   (pair_wr),
      .addr (pair_wr ? pair_wr_addr : f0_word),
      .wdata(pair_wr_data),
      .rdata(pair_rdata)
  );

  // SCALE READ
  assign sc_rd_en   = f0_fire & ~f0_end & ~f0_tensor;
  assign sc_rd_half = f0_par;
  assign sc_rd_base = f0_entry;

  // F1: RAM DATA
  reg f1_valid;
  reg [CTRL_W-1:0] f1_ctrl;
  reg f1_first;
  reg f1_tensor;
  reg [2:0] f1_sub;
  reg [3*ACC_W-1:0] f1_value;
  reg [14:0] f1_absmax;  // absmax is never negative
  reg [15:0] f1_tensor_scale;

  wire [CTRL_W-1:0] f0_ctrl = {
    f0_mask, f0_row, f0_token, f0_half, f0_word_last, f0_last, f0_group, f0_block_end, f0_end
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else if (clear) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= f0_fire;
    end
  end

  always @(posedge clk) begin
    f1_ctrl <= f0_ctrl;
    f1_first <= f0_first;
    f1_tensor <= f0_tensor;
    f1_sub <= f0_row[2:0];
    f1_value <= f0_value;
    f1_absmax <= f0_absmax;
    f1_tensor_scale <= f0_tensor_scale;
  end

  wire [PAIR_W-1:0] pair_read = pair_rdata[f1_sub*PAIR_W+:PAIR_W];

  // F2: OPERANDS
  reg f2_valid;
  reg [CTRL_W-1:0] f2_ctrl;
  reg [3*ACC_W-1:0] f2_value;
  reg [47:0] f2_scales;
  reg [PAIR_W-1:0] f2_pair;
  reg [FP_W-1:0] f2_absmax;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else if (clear) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  always @(posedge clk) begin
    f2_ctrl   <= f1_ctrl;
    f2_value  <= f1_value;
    f2_scales <= f1_tensor ? {3{f1_tensor_scale}} : sc_rd_scales;
    f2_pair   <= f1_first ? {PAIR_W{1'b0}} : pair_read;
    if (f1_absmax[14:7] == 8'd0) begin
      f2_absmax <= {FP_W{1'b0}};
    end else begin
      f2_absmax <= {1'b0, {4'd0, f1_absmax[14:7]} - 12'd127, 1'b1, f1_absmax[6:0], 16'd0};
    end
  end

  // PRODUCTS WITH THE WEIGHT SCALE
  wire [FP_W-1:0] term[0:2];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] term_low[0:2];  // build R only
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < 3; j = j + 1) begin : g_imul
      prs_dq_imul #(
          .ACC_W (ACC_W),
          .FRAC_W(FRAC_W),
          .LOW   (BUILD_R)
      ) u_imul (
          .clk     (clk),
          .value   (f2_value[j*ACC_W+:ACC_W]),
          .scale   (f2_scales[j*16+:16]),
          .prod    (term[j]),
          .prod_low(term_low[j])
      );
    end
  endgenerate

  // ACTIVATION SCALE
  wire [FP_W-1:0] act_scale_early;
  wire [FP_W-1:0] act_scale;

  prs_dq_fmul u_act_scale (
      .clk (clk),
      .a   (f2_absmax),
      .b   (INV127),
      .prod(act_scale_early)
  );

  prs_dq_pipe #(
      .WIDTH(FP_W),
      .DEPTH(IMUL_LAT - FMUL_LAT)
  ) u_act_scale_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (act_scale_early),
      .out_data(act_scale)
  );

  // M: CONTROL AND PAIR ALIGNED WITH THE PRODUCTS
  wire m_valid;
  wire [CTRL_W-1:0] m_ctrl;
  wire [PAIR_W-1:0] m_pair;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(IMUL_LAT),
      .RESET(1)
  ) u_m_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (f2_valid),
      .out_data(m_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W + PAIR_W),
      .DEPTH(IMUL_LAT)
  ) u_m_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({f2_ctrl, f2_pair}),
      .out_data({m_ctrl, m_pair})
  );

  wire [2:0] m_mask = m_ctrl[CTRL_MASK+:3];

  // PER ROW AND PER TENSOR: Y = BF16(RNE24(T * AS))
  wire [15:0] row_y_early[0:2];
  wire [47:0] row_y;

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_row
      wire [FP_W-1:0] scaled;
      prs_dq_fmul u_fmul (
          .clk (clk),
          .a   (term[j]),
          .b   (act_scale),
          .prod(scaled)
      );
      prs_dq_bf16 u_bf16 (
          .clk  (clk),
          .value(scaled),
          .bf16 (row_y_early[j])
      );
    end
  endgenerate

  prs_dq_pipe #(
      .WIDTH(48),
      .DEPTH(CHAIN_LAT + TAIL_LAT - ROW_LAT)
  ) u_row_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({row_y_early[2], row_y_early[1], row_y_early[0]}),
      .out_data(row_y)
  );

  // PER GROUP: THREE ACCUMULATION STEPS IN ASCENDING K
  wire [FP_W-1:0] step_sum[0:3];
  wire [FP_W-1:0] step_err[0:3];
  wire [FP_W-1:0] step_term[0:2];
  wire [2:0] step_use;

  assign step_sum[0]  = m_pair[FP_W-1:0];
  assign step_err[0]  = m_pair[PAIR_W-1:FP_W];
  assign step_term[0] = term[0];
  assign step_use[0]  = m_mask[0];

  prs_dq_pipe #(
      .WIDTH(FP_W + 1),
      .DEPTH(STEP_LAT)
  ) u_term1_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({m_mask[1], term[1]}),
      .out_data({step_use[1], step_term[1]})
  );

  prs_dq_pipe #(
      .WIDTH(FP_W + 1),
      .DEPTH(2 * STEP_LAT)
  ) u_term2_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({m_mask[2], term[2]}),
      .out_data({step_use[2], step_term[2]})
  );

  // Build R keeps the low part of each product, which step j adds to e two
  // adds after its high part.
  wire [FP_W-1:0] step_low[0:2];

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_step
      if (BUILD_R != 0) begin : g_low
        prs_dq_pipe #(
            .WIDTH(FP_W),
            .DEPTH(IMUL_LAT - LOW_LAT + j * STEP_LAT + 2 * ADD_LAT)
        ) u_low_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (term_low[j]),
            .out_data(step_low[j])
        );
      end else begin : g_no_low
        assign step_low[j] = {FP_W{1'b0}};
      end

      prs_dq_twosum #(
          .LOW(BUILD_R)
      ) u_step (
          .clk     (clk),
          .sum_in  (step_sum[j]),
          .err_in  (step_err[j]),
          .term    (step_term[j]),
          .use_term(step_use[j]),
          .term_low(step_low[j]),
          .sum_out (step_sum[j+1]),
          .err_out (step_err[j+1])
      );
    end
  endgenerate

  // C: CONTROL AT THE END OF THE CHAIN
  wire c_valid;
  wire [CTRL_W-1:0] c_ctrl;
  wire [FP_W-1:0] c_act_scale;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(CHAIN_LAT),
      .RESET(1)
  ) u_c_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (m_valid),
      .out_data(c_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W + FP_W),
      .DEPTH(CHAIN_LAT)
  ) u_c_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({m_ctrl, act_scale}),
      .out_data({c_ctrl, c_act_scale})
  );

  wire c_end = c_ctrl[CTRL_END];
  wire c_group = c_ctrl[CTRL_GROUP];
  wire c_last = c_ctrl[CTRL_LAST];
  wire c_word_last = c_ctrl[CTRL_WORD_LAST];
  wire [2:0] c_token = c_ctrl[CTRL_TOKEN+:3];
  wire [7:0] c_row = c_ctrl[CTRL_ROW+:8];

  // PAIR WRITE-BACK
  // Every row below the tile's row count gets exactly one op per pass, so
  // a word is rebuilt whole and needs no read-modify-write.
  reg [ROWS_PER_WORD*PAIR_W-1:0] wb_data;
  wire c_writes = c_valid & ~c_end & c_group & ~c_last;
  wire [2:0] c_sub = c_row[2:0];
  wire [PAIR_W-1:0] c_pair = {step_err[3], step_sum[3]};

  reg [ROWS_PER_WORD*PAIR_W-1:0] wb_merged;
  integer r;
  always @(*) begin
    wb_merged = wb_data;
    for (r = 0; r < ROWS_PER_WORD; r = r + 1) begin
      if (c_sub == r[2:0]) begin
        wb_merged[r*PAIR_W+:PAIR_W] = c_pair;
      end
    end
  end

  always @(posedge clk) begin
    if (c_writes) begin
      wb_data <= wb_merged;
    end
  end

  assign pair_wr = c_writes & c_word_last;
  assign pair_wr_addr = {c_token, c_row[7:3]};
  assign pair_wr_data = {{(PAIR_RAM_W - ROWS_PER_WORD * PAIR_W) {1'b0}}, wb_merged};

  // GROUP RESULT: Y = BF16(RNE24(RNE24(S + E) * AS))
  wire [FP_W-1:0] group_total;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] group_total_err;  // only the rounded s + e is scaled
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FP_W-1:0] group_act_scale;
  wire [FP_W-1:0] group_scaled;
  wire [15:0] group_y;

  prs_dq_fadd u_total (
      .clk(clk),
      .a  (step_sum[3]),
      .b  (step_err[3]),
      .sum(group_total),
      .err(group_total_err)
  );

  prs_dq_pipe #(
      .WIDTH(FP_W),
      .DEPTH(ADD_LAT)
  ) u_group_scale_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (c_act_scale),
      .out_data(group_act_scale)
  );

  prs_dq_fmul u_group_fmul (
      .clk (clk),
      .a   (group_total),
      .b   (group_act_scale),
      .prod(group_scaled)
  );

  prs_dq_bf16 u_group_bf16 (
      .clk  (clk),
      .value(group_scaled),
      .bf16 (group_y)
  );

  // OUTPUT
  wire out_valid;
  wire [CTRL_W-1:0] out_ctrl;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(TAIL_LAT),
      .RESET(1)
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (c_valid),
      .out_data(out_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W),
      .DEPTH(TAIL_LAT)
  ) u_out_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (c_ctrl),
      .out_data(out_ctrl)
  );

  wire out_end = out_ctrl[CTRL_END];
  wire out_group = out_ctrl[CTRL_GROUP];
  wire out_last = out_ctrl[CTRL_LAST];

  assign res_valid = out_valid;
  assign res_end = out_end;
  assign res_block_end = out_ctrl[CTRL_BLOCK_END];
  assign res_half = out_ctrl[CTRL_HALF];
  assign res_token = out_ctrl[CTRL_TOKEN+:3];
  assign res_row = out_ctrl[CTRL_ROW+:8];
  assign res_mask = out_end ? 3'b000 : (out_group ? {2'b00, out_last} : out_ctrl[CTRL_MASK+:3]);
  assign res_value = out_group ? {32'd0, group_y} : row_y;

endmodule
