// Dequantize datapath: scale lookup, products, group sums and BF16 rounding.
module prs_dq_fp #(
    parameter integer ACC_W  = 32,
    parameter integer FRAC_W = 0,
    parameter integer SPANS  = 3
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    // operations
    input  wire                op_valid,
    output wire                op_ready,
    input  wire                op_end,
    input  wire                op_block_end,
    input  wire                op_group,
    input  wire                op_spread,
    input  wire                op_tensor,
    input  wire                op_first,
    input  wire                op_last,
    input  wire                op_word_last,
    input  wire [         1:0] op_slot,
    input  wire                op_half,
    input  wire [         2:0] op_token,
    input  wire [         7:0] op_row,
    input  wire [         2:0] op_mask,
    input  wire [ 3*ACC_W-1:0] op_value,
    input  wire [         9:0] op_entry,
    input  wire [        15:0] op_absmax,
    input  wire [        15:0] op_tensor_scale,
    // scale store
    output wire                sc_rd_en,
    output wire                sc_rd_hold,
    output wire [         1:0] sc_rd_slot,
    output wire [         9:0] sc_rd_base,
    input  wire [16*SPANS-1:0] sc_rd_scales,
    // results
    output wire                res_valid,
    output wire                res_end,
    output wire                res_block_end,
    output wire                res_half,
    output wire [         2:0] res_token,
    output wire [         7:0] res_row,
    output wire [   SPANS-1:0] res_mask,
    output wire [16*SPANS-1:0] res_value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP_W = PRS_DQ_FP_W;
  localparam integer SUM_W = PRS_DQ_SUM_W;
  localparam integer PAIR_W = PRS_DQ_PAIR_W;
  localparam integer TERM_SIG_W = ACC_W + 8;  // exact product of a span and a BF16 scale
  localparam integer TERM_W = 1 + PRS_DQ_EXP_W + TERM_SIG_W;
  localparam integer ROWS_PER_WORD = PRS_DQ_PAIR_ROWS;
  localparam integer WORD_W = 8;
  localparam integer IMUL_LAT = PRS_DQ_IMUL_LAT;
  localparam integer ASCALE_LAT = 2;
  localparam integer FMUL_LAT = 3;
  localparam integer NARROW_LAT = 1;
  // The issue stage and the chain take the step latency from here.
  localparam integer STEP_LAT = PRS_DQ_STEP_LAT;
  localparam integer CHAIN_LAT = SPANS * STEP_LAT;
  localparam integer BF16_LAT = 2;
  localparam integer TAIL_LAT = NARROW_LAT + FMUL_LAT + BF16_LAT;
  localparam integer ROW_LAT = FMUL_LAT + BF16_LAT;
  // Cycles from the chain input to the group sum's activation scale.
  localparam integer GROUP_SCALE_LAT = CHAIN_LAT + NARROW_LAT - ASCALE_LAT;
  // Cycles from an F1 load to the pair write at the end of the chain.
  localparam integer HAZARD_DEPTH = 2 + IMUL_LAT + CHAIN_LAT;
  // Cycles a row op waits after a group op, so its result comes out later.
  localparam integer ROW_GAP = CHAIN_LAT + TAIL_LAT - ROW_LAT;
  // control word carried beside the datapath
  localparam integer CTRL_END = 0;
  localparam integer CTRL_BLOCK_END = 1;
  localparam integer CTRL_GROUP = 2;
  localparam integer CTRL_LAST = 3;
  localparam integer CTRL_WORD_LAST = 4;
  localparam integer CTRL_HALF = 5;
  localparam integer CTRL_FINAL = 6;  // last span of the row in this op
  localparam integer CTRL_RESUME = 7;  // the row's sum comes back from the step
  localparam integer CTRL_TOKEN = 8;  // 3 bits
  localparam integer CTRL_ROW = 11;  // 8 bits
  localparam integer CTRL_SPREAD = 19;  // the op's rows take a step each
  localparam integer CTRL_MASK = 20;  // SPANS bits
  localparam integer CTRL_W = 20 + SPANS;

  // ISSUE
  wire f1_valid;
  wire f1_end;
  wire f1_block_end;
  wire f1_group;
  wire f1_spread;
  wire f1_last;
  wire f1_word_last;
  wire f1_half;
  wire f1_final;
  wire f1_resume;
  wire [2:0] f1_token;
  wire [7:0] f1_row;
  wire [SPANS-1:0] f1_mask;
  wire f1_first;
  wire f1_tensor;
  wire [SPANS*ACC_W-1:0] f1_value;
  wire [SPANS-1:0] f1_use;
  wire [14:0] f1_absmax;  // absmax is never negative
  wire [15:0] f1_tensor_scale;
  wire [SPANS*PAIR_W-1:0] pair_read;
  wire pair_wr;
  wire [WORD_W-1:0] pair_wr_addr;
  wire [ROWS_PER_WORD*PAIR_W-1:0] pair_wr_data;

  prs_dq_issue #(
      .ACC_W       (ACC_W),
      .SPANS       (SPANS),
      .STEP_LAT    (STEP_LAT),
      .HAZARD_DEPTH(HAZARD_DEPTH),
      .ROW_GAP     (ROW_GAP)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .op_valid       (op_valid),
      .op_ready       (op_ready),
      .op_end         (op_end),
      .op_block_end   (op_block_end),
      .op_group       (op_group),
      .op_spread      (op_spread),
      .op_tensor      (op_tensor),
      .op_first       (op_first),
      .op_last        (op_last),
      .op_word_last   (op_word_last),
      .op_slot        (op_slot),
      .op_half        (op_half),
      .op_token       (op_token),
      .op_row         (op_row),
      .op_mask        (op_mask),
      .op_value       (op_value),
      .op_entry       (op_entry),
      .op_absmax      (op_absmax),
      .op_tensor_scale(op_tensor_scale),
      .pair_wr        (pair_wr),
      .pair_wr_addr   (pair_wr_addr),
      .pair_wr_data   (pair_wr_data),
      .sc_rd_en       (sc_rd_en),
      .sc_rd_hold     (sc_rd_hold),
      .sc_rd_slot     (sc_rd_slot),
      .sc_rd_base     (sc_rd_base),
      .f1_valid       (f1_valid),
      .f1_end         (f1_end),
      .f1_block_end   (f1_block_end),
      .f1_group       (f1_group),
      .f1_spread      (f1_spread),
      .f1_last        (f1_last),
      .f1_word_last   (f1_word_last),
      .f1_half        (f1_half),
      .f1_final       (f1_final),
      .f1_resume      (f1_resume),
      .f1_token       (f1_token),
      .f1_row         (f1_row),
      .f1_mask        (f1_mask),
      .f1_first       (f1_first),
      .f1_tensor      (f1_tensor),
      .f1_value       (f1_value),
      .f1_use         (f1_use),
      .f1_absmax      (f1_absmax),
      .f1_tensor_scale(f1_tensor_scale),
      .f1_pair        (pair_read)
  );

  wire [CTRL_W-1:0] f1_ctrl = {
    f1_mask,
    f1_spread,
    f1_row,
    f1_token,
    f1_resume,
    f1_final,
    f1_half,
    f1_word_last,
    f1_last,
    f1_group,
    f1_block_end,
    f1_end
  };

  // F2: OPERANDS
  // An empty position adds +0 to the row's sum, which leaves it unchanged
  // because the sum is never -0.
  reg f2_valid;
  reg [CTRL_W-1:0] f2_ctrl;
  reg [SPANS*ACC_W-1:0] f2_value;
  reg [16*SPANS-1:0] f2_scales;
  reg [SPANS*PAIR_W-1:0] f2_pair;
  reg [14:0] f2_absmax;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else if (clear) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  integer p;
  always @(posedge clk) begin
    f2_ctrl   <= f1_ctrl;
    f2_pair   <= f1_first ? {(SPANS * PAIR_W) {1'b0}} : pair_read;
    f2_absmax <= f1_absmax;
    for (p = 0; p < SPANS; p = p + 1) begin
      f2_value[p*ACC_W+:ACC_W] <= f1_use[p] ? f1_value[p*ACC_W+:ACC_W] : {ACC_W{1'b0}};
      f2_scales[p*16+:16] <= ~f1_use[p] ? 16'd0 : (f1_tensor ? f1_tensor_scale : sc_rd_scales[p*16+:16]);
    end
  end

  // PRODUCTS WITH THE WEIGHT SCALE
  // Row ops scale the rounded product, and group ops sum the exact one.
  wire [FP_W-1:0] term[0:SPANS-1];
  wire [SPANS*TERM_W-1:0] terms;

  genvar j;
  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_imul
      prs_dq_imul #(
          .ACC_W (ACC_W),
          .FRAC_W(FRAC_W)
      ) u_imul (
          .clk  (clk),
          .value(f2_value[j*ACC_W+:ACC_W]),
          .scale(f2_scales[j*16+:16]),
          .prod (term[j]),
          .exact(terms[j*TERM_W+:TERM_W])
      );
    end
  endgenerate

  // M: CONTROL, PAIR AND ABSMAX ALIGNED WITH THE PRODUCTS
  wire m_valid;
  wire [CTRL_W-1:0] m_ctrl;
  wire [SPANS*PAIR_W-1:0] m_pair;
  wire [14:0] m_absmax;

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
      .WIDTH(CTRL_W + SPANS * PAIR_W + 15),
      .DEPTH(IMUL_LAT)
  ) u_m_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({f2_ctrl, f2_pair, f2_absmax}),
      .out_data({m_ctrl, m_pair, m_absmax})
  );

  wire m_group = m_ctrl[CTRL_GROUP];

  // PER ROW AND PER TENSOR: Y = BF16(RNE24(T * AS))
  // Lane 0 rounds row and group results in one unit, see below.
  wire [FP_W-1:0] act_scale;
  wire [14:0] row_absmax;
  wire [15:0] lane0_y;

  prs_dq_pipe #(
      .WIDTH(15),
      .DEPTH(IMUL_LAT - ASCALE_LAT)
  ) u_row_absmax (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (f2_absmax),
      .out_data(row_absmax)
  );

  wire [16*SPANS-1:0] row_y;

  assign row_y[15:0] = lane0_y;

  wire row_valid;
  wire [CTRL_W-1:0] row_ctrl;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(ROW_LAT),
      .RESET(1)
  ) u_row_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (m_valid & ~m_group),
      .out_data(row_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W),
      .DEPTH(ROW_LAT)
  ) u_row_ctrl (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (m_ctrl),
      .out_data(row_ctrl)
  );

  // PER GROUP: ACCUMULATION STEPS IN ASCENDING K
  wire c_valid;
  wire [CTRL_W-1:0] c_ctrl;
  wire [SPANS*SUM_W-1:0] c_sums;

  prs_dq_chain #(
      .SPANS     (SPANS),
      .CTRL_W    (CTRL_W),
      .TERM_SIG_W(TERM_SIG_W),
      .STEP_LAT  (STEP_LAT)
  ) u_chain (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (m_valid & m_group),
      .in_ctrl  (m_ctrl),
      .in_spread(m_ctrl[CTRL_SPREAD]),
      .in_resume(m_ctrl[CTRL_RESUME]),
      .in_pair  (m_pair),
      .in_terms (terms),
      .out_valid(c_valid),
      .out_ctrl (c_ctrl),
      .out_sums (c_sums)
  );

  wire c_end = c_ctrl[CTRL_END];
  wire c_last = c_ctrl[CTRL_LAST];
  wire c_final = c_ctrl[CTRL_FINAL];
  wire c_word_last = c_ctrl[CTRL_WORD_LAST];
  wire [2:0] c_token = c_ctrl[CTRL_TOKEN+:3];
  wire [7:0] c_row = c_ctrl[CTRL_ROW+:8];

  // PAIR WRITE-BACK
  // Every row below the tile's row count gets exactly one final span per
  // pass, in row order, so a word is rebuilt whole and needs no
  // read-modify-write.
  wire [ROWS_PER_WORD*PAIR_W-1:0] wb_data;
  wire c_writes = c_valid & ~c_end & ~c_last & c_final;
  wire [2:0] c_sub = c_row[2:0];
  wire [PAIR_W-1:0] c_pair = c_sums[SUM_W-1:0];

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

  prs_gated_reg #(
      .WIDTH(ROWS_PER_WORD * PAIR_W)
  ) u_wb_reg (
      .clk (clk),
      .load(c_writes),
      .d   (wb_merged),
      .q   (wb_data)
  );

  assign pair_wr = c_writes & c_word_last;
  assign pair_wr_addr = {c_token, c_row[7:3]};
  assign pair_wr_data = wb_merged;

  // GROUP RESULT: Y = BF16(RNE24(RNE24(ACC) * AS))
  // Only lane 0 has a result in a chained op, and every lane in a spread op.
  wire [FP_W-1:0] group_total[0:SPANS-1];
  wire [14:0] group_absmax;

  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_total
      prs_dq_narrow u_total (
          .clk  (clk),
          .sum  (c_sums[j*SUM_W+:SUM_W]),
          .value(group_total[j])
      );
    end
  endgenerate

  prs_dq_pipe #(
      .WIDTH(15),
      .DEPTH(GROUP_SCALE_LAT)
  ) u_group_absmax (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (m_absmax),
      .out_data(group_absmax)
  );

  // LANE ROUNDING
  // A group op reaches the units ROW_GAP cycles later than a row op loaded in
  // the same cycle, and a row op loads more than ROW_GAP cycles after any
  // group op, so the two never meet. The absmax goes in two cycles before the
  // product, for the activation scale, which lane 0 makes for every lane. For
  // a group op that is before the chain's output, so it is taken at the chain
  // input.
  wire group_at_scale;
  wire group_at_product;
  wire [FP_W-1:0] lane0_scaled;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(GROUP_SCALE_LAT),
      .RESET(1)
  ) u_group_at_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (m_valid & m_group),
      .out_data(group_at_scale)
  );

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(ASCALE_LAT),
      .RESET(1)
  ) u_group_at_product (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (group_at_scale),
      .out_data(group_at_product)
  );

  prs_dq_ascale u_ascale (
      .clk   (clk),
      .absmax(group_at_scale ? group_absmax : row_absmax),
      .scale (act_scale)
  );

  prs_dq_fmul u_fmul (
      .clk (clk),
      .a   (group_at_product ? group_total[0] : term[0]),
      .b   (act_scale),
      .prod(lane0_scaled)
  );

  prs_dq_bf16 u_bf16 (
      .clk  (clk),
      .value(lane0_scaled),
      .bf16 (lane0_y)
  );

  generate
    for (j = 1; j < SPANS; j = j + 1) begin : g_row
      wire [FP_W-1:0] scaled;

      prs_dq_fmul u_fmul (
          .clk (clk),
          .a   (group_at_product ? group_total[j] : term[j]),
          .b   (act_scale),
          .prod(scaled)
      );

      prs_dq_bf16 u_bf16 (
          .clk  (clk),
          .value(scaled),
          .bf16 (row_y[j*16+:16])
      );
    end
  endgenerate

  wire group_valid;
  wire [CTRL_W-1:0] group_ctrl;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(TAIL_LAT),
      .RESET(1)
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (c_valid),
      .out_data(group_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W),
      .DEPTH(TAIL_LAT)
  ) u_out_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (c_ctrl),
      .out_data(group_ctrl)
  );

  // OUTPUT
  // A chained group result is one value in lane 0.
  localparam [SPANS-1:0] LANE0 = 1;
  wire [CTRL_W-1:0] out_ctrl = row_valid ? row_ctrl : group_ctrl;
  wire out_end = out_ctrl[CTRL_END];
  wire group_result = group_ctrl[CTRL_LAST] & group_ctrl[CTRL_FINAL];
  wire group_spread = group_ctrl[CTRL_SPREAD];
  wire [SPANS-1:0] group_lanes = group_spread ? group_ctrl[CTRL_MASK+:SPANS] : LANE0;
  wire [SPANS-1:0] group_mask = group_result ? group_lanes : {SPANS{1'b0}};
  wire [16*SPANS-1:0] group_value;

  generate
    if (SPANS == 1) begin : g_one_value
      assign group_value = lane0_y;
    end else begin : g_lane0_value
      assign group_value = group_spread ? row_y : {{(16 * SPANS - 16) {1'b0}}, lane0_y};
    end
  endgenerate

  assign res_valid = row_valid | group_valid;
  assign res_end = out_end;
  assign res_block_end = out_ctrl[CTRL_BLOCK_END];
  assign res_half = out_ctrl[CTRL_HALF];
  assign res_token = out_ctrl[CTRL_TOKEN+:3];
  assign res_row = out_ctrl[CTRL_ROW+:8];
  assign res_mask = out_end ? {SPANS{1'b0}} : (row_valid ? row_ctrl[CTRL_MASK+:SPANS] : group_mask);
  assign res_value = row_valid ? row_y : group_value;

endmodule
