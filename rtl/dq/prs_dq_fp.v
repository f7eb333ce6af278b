// Dequantize datapath: scale lookup, products, compensated group sums and BF16 rounding.
module prs_dq_fp #(
    parameter integer BUILD_R = 0,
    parameter integer ACC_W   = 32,
    parameter integer FRAC_W  = 0,
    parameter integer SPANS   = 3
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
    input  wire                op_tensor,
    input  wire                op_first,
    input  wire                op_last,
    input  wire                op_word_last,
    input  wire                op_par,
    input  wire                op_half,
    input  wire [         2:0] op_token,
    input  wire [         7:0] op_row,
    input  wire [         2:0] op_mask,
    input  wire [ 3*ACC_W-1:0] op_value,
    input  wire [         9:0] op_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        15:0] op_absmax,        // the sign bit is always clear
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        15:0] op_tensor_scale,
    // scale store
    output wire                sc_rd_en,
    output wire                sc_rd_hold,
    output wire                sc_rd_half,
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

  localparam integer FP_W = 37;
  localparam integer PAIR_W = 2 * FP_W;
  localparam integer ROWS_PER_WORD = 8;
  localparam integer PAIR_RAM_W = 768;
  localparam integer PAIR_RAM_DEPTH = 256;
  localparam integer WORD_W = 8;
  localparam integer IMUL_LAT = 4;
  localparam integer LOW_LAT = IMUL_LAT + 1;
  localparam integer ASCALE_LAT = 2;
  localparam integer FMUL_LAT = 3;
  localparam integer ADD_LAT = 5;
  localparam integer STEP_LAT = ((BUILD_R != 0) ? 3 : 2) * ADD_LAT;
  localparam integer CHAIN_LAT = SPANS * STEP_LAT;
  localparam integer BF16_LAT = 2;
  localparam integer TAIL_LAT = ADD_LAT + FMUL_LAT + BF16_LAT;
  localparam integer ROW_LAT = FMUL_LAT + BF16_LAT;
  // Cycles from an F1 load to the pair write at the end of the chain.
  localparam integer HAZARD_DEPTH = 2 + IMUL_LAT + CHAIN_LAT;
  // Cycles a row op waits after a group op, so its result comes out later.
  localparam integer ROW_GAP = CHAIN_LAT + TAIL_LAT - ROW_LAT;
  localparam integer GAP_W = 6;
  // control word carried beside the datapath
  localparam integer CTRL_END = 0;
  localparam integer CTRL_BLOCK_END = 1;
  localparam integer CTRL_GROUP = 2;
  localparam integer CTRL_LAST = 3;
  localparam integer CTRL_WORD_LAST = 4;
  localparam integer CTRL_HALF = 5;
  localparam integer CTRL_FINAL = 6;  // last span of the row in this op
  localparam integer CTRL_RESUME = 7;  // (s, e) comes back from the step
  localparam integer CTRL_TOKEN = 8;  // 3 bits
  localparam integer CTRL_ROW = 11;  // 8 bits
  localparam integer CTRL_MASK = 19;  // SPANS bits
  localparam integer CTRL_W = 19 + SPANS;
  // span return, one span per cycle
  localparam integer RET_W = 2 + 2 * ACC_W + 8 + 1 + 10;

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

  wire f0_clk;

  prs_clk_gate u_f0_gate (
      .clk (clk),
      .en  (op_ready & op_valid),
      .gclk(f0_clk)
  );

  always @(posedge f0_clk) begin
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

  // F1 LOAD
  // With one span per cycle, a group op runs its row's spans one after
  // another. Each later span returns exactly one step latency after the
  // previous one, so it meets that span's (s, e) at the step output, and it
  // takes the load slot ahead of F0. While spans are out, F0 holds an op of
  // the same pass, because the pass's end op waits for them, so the pass
  // fields are taken from F0.
  wire ret_due;
  wire ret_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] ret_rest;  // read only with one span per cycle
  wire [2*ACC_W-1:0] ret_values;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] ret_row;
  wire ret_word_last;
  wire [9:0] ret_entry;

  wire load = f0_fire | ret_due;
  reg [1:0] load_pos;
  reg [1:0] load_rest;
  reg [SPANS*ACC_W-1:0] load_value;
  wire [7:0] load_row = ret_due ? ret_row : f0_row;
  wire load_word_last = ret_due ? ret_word_last : f0_word_last;
  wire [9:0] load_entry = ret_due ? ret_entry : f0_entry;
  wire load_group = ret_due | f0_group;
  wire load_final = (load_rest == 2'b00);

  generate
    if (SPANS == 1) begin : g_pick
      always @(*) begin
        if (ret_due) begin
          load_pos   = ret_rest[0] ? 2'd1 : 2'd2;
          load_rest  = {ret_rest[1] & ret_rest[0], 1'b0};
          load_value = ret_rest[0] ? ret_values[ACC_W-1:0] : ret_values[2*ACC_W-1:ACC_W];
        end else begin
          load_pos = f0_mask[0] ? 2'd0 : (f0_mask[1] ? 2'd1 : 2'd2);
          load_rest = f0_group ? {f0_mask[2] & (f0_mask[1] | f0_mask[0]), f0_mask[1] & f0_mask[0]} :
              2'b00;
          load_value = f0_value[load_pos*ACC_W+:ACC_W];
        end
      end

      // SPAN RETURN
      reg [STEP_LAT-1:0] ret_valid;
      reg [RET_W-1:0] ret_data[0:STEP_LAT-1];
      wire ret_push = load & ~load_final;
      wire [2*ACC_W-1:0] push_values = ret_due ? ret_values : f0_value[3*ACC_W-1:ACC_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ret_valid <= {STEP_LAT{1'b0}};
        end else if (clear) begin
          ret_valid <= {STEP_LAT{1'b0}};
        end else begin
          ret_valid <= {ret_valid[STEP_LAT-2:0], ret_push};
        end
      end

      integer r;
      always @(posedge clk) begin
        ret_data[0] <= {load_rest, push_values, load_row, load_word_last, load_entry};
        for (r = 1; r < STEP_LAT; r = r + 1) begin
          ret_data[r] <= ret_data[r-1];
        end
      end

      assign ret_due = ret_valid[STEP_LAT-1];
      assign ret_busy = |ret_valid;
      assign {ret_rest, ret_values, ret_row, ret_word_last, ret_entry} = ret_data[STEP_LAT-1];
    end else begin : g_whole
      always @(*) begin
        load_pos   = 2'd0;
        load_rest  = 2'b00;
        load_value = f0_value;
      end

      assign ret_due = 1'b0;
      assign ret_busy = 1'b0;
      assign {ret_rest, ret_values, ret_row, ret_word_last, ret_entry} = {RET_W{1'b0}};
    end
  endgenerate

  // ROW OPS AFTER GROUP OPS
  // Row results leave earlier than group results, so a row op waits until
  // the last group op is far enough ahead.
  reg [GAP_W-1:0] row_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_gap <= {GAP_W{1'b0}};
    end else if (clear) begin
      row_gap <= {GAP_W{1'b0}};
    end else if (load && load_group) begin
      row_gap <= ROW_GAP[GAP_W-1:0];
    end else if (row_gap != {GAP_W{1'b0}}) begin
      row_gap <= row_gap - 1'b1;
    end
  end

  // PAIR STORE HAZARDS
  // An op of a newer tile may read a pair word only after every op of an
  // older tile that writes the same word has written it.
  wire [WORD_W-1:0] f0_word = {f0_token, f0_row[7:3]};
  wire pair_need = f0_valid & ~f0_end & f0_group & ~f0_first;
  wire load_writes = load & load_group & ~(f0_end & ~ret_due) & ~f0_last & load_final;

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
      hz_valid <= {hz_valid[HAZARD_DEPTH-2:0], load_writes};
    end
  end

  integer k;
  always @(posedge clk) begin
    hz_par <= {hz_par[HAZARD_DEPTH-2:0], f0_par};
    hz_word[0] <= {f0_token, load_row[7:3]};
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
  // The end op of a pass waits for the pass's returning spans.
  wire stall = (pair_need & (hazard | (~pair_hit & pair_wr))) | (f0_end & ret_busy) |
      (~f0_group & (row_gap != {GAP_W{1'b0}}));
  assign f0_fire = f0_valid & ~stall & ~ret_due;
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
  assign sc_rd_en   = (f0_fire & ~f0_end & ~f0_tensor) | ret_due;
  assign sc_rd_hold = ret_busy;
  assign sc_rd_half = f0_par;
  assign sc_rd_base = load_entry + {8'd0, load_pos};

  // F1: RAM DATA
  reg f1_valid;
  reg [CTRL_W-1:0] f1_ctrl;
  reg f1_first;
  reg f1_tensor;
  reg [2:0] f1_sub;
  reg [SPANS*ACC_W-1:0] f1_value;
  reg [SPANS-1:0] f1_use;
  reg [14:0] f1_absmax;  // absmax is never negative
  reg [15:0] f1_tensor_scale;

  wire load_end = f0_end & ~ret_due;
  wire [CTRL_W-1:0] load_ctrl = {
    f0_mask[SPANS-1:0],
    load_row,
    f0_token,
    ret_due,
    load_final,
    f0_half,
    load_word_last,
    f0_last,
    load_group,
    f0_block_end & ~ret_due,
    load_end
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else if (clear) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= load;
    end
  end

  always @(posedge clk) begin
    f1_ctrl <= load_ctrl;
    f1_first <= f0_first;
    f1_tensor <= f0_tensor & ~ret_due;
    f1_sub <= load_row[2:0];
    f1_value <= load_value;
    f1_use <= (SPANS == 1) ? {SPANS{1'b1}} : f0_mask[SPANS-1:0];
    f1_absmax <= f0_absmax;
    f1_tensor_scale <= f0_tensor_scale;
  end

  wire [PAIR_W-1:0] pair_read = pair_rdata[f1_sub*PAIR_W+:PAIR_W];

  // F2: OPERANDS
  // An empty position adds +0 to (s, e), which leaves both unchanged because
  // neither is ever -0.
  reg f2_valid;
  reg [CTRL_W-1:0] f2_ctrl;
  reg [SPANS*ACC_W-1:0] f2_value;
  reg [16*SPANS-1:0] f2_scales;
  reg [PAIR_W-1:0] f2_pair;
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
    f2_pair   <= f1_first ? {PAIR_W{1'b0}} : pair_read;
    f2_absmax <= f1_absmax;
    for (p = 0; p < SPANS; p = p + 1) begin
      f2_value[p*ACC_W+:ACC_W] <= f1_use[p] ? f1_value[p*ACC_W+:ACC_W] : {ACC_W{1'b0}};
      f2_scales[p*16+:16] <= ~f1_use[p] ? 16'd0 : (f1_tensor ? f1_tensor_scale : sc_rd_scales[p*16+:16]);
    end
  end

  // PRODUCTS WITH THE WEIGHT SCALE
  wire [FP_W-1:0] term[0:SPANS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] term_low[0:SPANS-1];  // build R only
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_imul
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

  // M: CONTROL, PAIR AND ABSMAX ALIGNED WITH THE PRODUCTS
  wire m_valid;
  wire [CTRL_W-1:0] m_ctrl;
  wire [PAIR_W-1:0] m_pair;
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
      .WIDTH(CTRL_W + PAIR_W + 15),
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

  generate
    for (j = 1; j < SPANS; j = j + 1) begin : g_row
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
          .bf16 (row_y[j*16+:16])
      );
    end
  endgenerate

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
  wire [FP_W-1:0] step_sum  [  0:SPANS];
  wire [FP_W-1:0] step_err  [  0:SPANS];
  wire [FP_W-1:0] step_term [0:SPANS-1];
  wire [FP_W-1:0] chain_sum;
  wire [FP_W-1:0] chain_err;

  assign step_sum[SPANS] = chain_sum;
  assign step_err[SPANS] = chain_err;

  generate
    if (SPANS == 1) begin : g_loop
      wire m_resume = m_ctrl[CTRL_RESUME];
      assign step_sum[0] = m_resume ? chain_sum : m_pair[FP_W-1:0];
      assign step_err[0] = m_resume ? chain_err : m_pair[PAIR_W-1:FP_W];
    end else begin : g_chain
      assign step_sum[0] = m_pair[FP_W-1:0];
      assign step_err[0] = m_pair[PAIR_W-1:FP_W];
    end
  endgenerate

  // Build R keeps the low part of each product, which step j adds to e two
  // adds after its high part.
  wire [FP_W-1:0] step_low[0:SPANS-1];

  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_step
      if (j == 0) begin : g_first
        assign step_term[j] = term[j];
      end else begin : g_later
        prs_dq_pipe #(
            .WIDTH(FP_W),
            .DEPTH(j * STEP_LAT)
        ) u_term_delay (
            .clk     (clk),
            .rst_n   (1'b1),
            .clear   (1'b0),
            .in_data (term[j]),
            .out_data(step_term[j])
        );
      end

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

      if (j == SPANS - 1) begin : g_end
        prs_dq_twosum #(
            .LOW(BUILD_R)
        ) u_step (
            .clk     (clk),
            .sum_in  (step_sum[j]),
            .err_in  (step_err[j]),
            .term    (step_term[j]),
            .term_low(step_low[j]),
            .sum_out (chain_sum),
            .err_out (chain_err)
        );
      end else begin : g_inner
        prs_dq_twosum #(
            .LOW(BUILD_R)
        ) u_step (
            .clk     (clk),
            .sum_in  (step_sum[j]),
            .err_in  (step_err[j]),
            .term    (step_term[j]),
            .term_low(step_low[j]),
            .sum_out (step_sum[j+1]),
            .err_out (step_err[j+1])
        );
      end
    end
  endgenerate

  // C: CONTROL AT THE END OF THE CHAIN
  wire c_valid;
  wire [CTRL_W-1:0] c_ctrl;
  wire [14:0] c_absmax;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(CHAIN_LAT),
      .RESET(1)
  ) u_c_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (m_valid & m_group),
      .out_data(c_valid)
  );

  prs_dq_pipe #(
      .WIDTH(CTRL_W + 15),
      .DEPTH(CHAIN_LAT)
  ) u_c_data (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data ({m_ctrl, m_absmax}),
      .out_data({c_ctrl, c_absmax})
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
  reg [ROWS_PER_WORD*PAIR_W-1:0] wb_data;
  wire c_writes = c_valid & ~c_end & ~c_last & c_final;
  wire [2:0] c_sub = c_row[2:0];
  wire [PAIR_W-1:0] c_pair = {step_err[SPANS], step_sum[SPANS]};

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

  wire wb_clk;

  prs_clk_gate u_wb_gate (
      .clk (clk),
      .en  (c_writes),
      .gclk(wb_clk)
  );

  always @(posedge wb_clk) begin
    wb_data <= wb_merged;
  end

  assign pair_wr = c_writes & c_word_last;
  assign pair_wr_addr = {c_token, c_row[7:3]};
  assign pair_wr_data = {{(PAIR_RAM_W - ROWS_PER_WORD * PAIR_W) {1'b0}}, wb_merged};

  // GROUP RESULT: Y = BF16(RNE24(RNE24(S + E) * AS))
  wire [FP_W-1:0] group_total;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] group_total_err;  // only the rounded s + e is scaled
  /* verilator lint_on UNUSEDSIGNAL */
  wire [14:0] group_absmax;

  prs_dq_fadd u_total (
      .clk(clk),
      .a  (step_sum[SPANS]),
      .b  (step_err[SPANS]),
      .sum(group_total),
      .err(group_total_err)
  );

  prs_dq_pipe #(
      .WIDTH(15),
      .DEPTH(ADD_LAT - ASCALE_LAT)
  ) u_group_absmax (
      .clk     (clk),
      .rst_n   (1'b1),
      .clear   (1'b0),
      .in_data (c_absmax),
      .out_data(group_absmax)
  );

  // LANE 0 ROUNDING
  // A group op reaches the unit ROW_GAP cycles later than a row op loaded in
  // the same cycle, and a row op loads more than ROW_GAP cycles after any
  // group op, so the two never meet. The absmax goes in two cycles before the
  // product, for the activation scale.
  wire group_at_scale;
  wire group_at_product;
  wire [FP_W-1:0] lane0_scaled;

  prs_dq_pipe #(
      .WIDTH(1),
      .DEPTH(ADD_LAT - ASCALE_LAT),
      .RESET(1)
  ) u_group_at_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_data (c_valid),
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
      .a   (group_at_product ? group_total : term[0]),
      .b   (act_scale),
      .prod(lane0_scaled)
  );

  prs_dq_bf16 u_bf16 (
      .clk  (clk),
      .value(lane0_scaled),
      .bf16 (lane0_y)
  );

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
  // A group result is one value in lane 0.
  localparam [SPANS-1:0] LANE0 = 1;
  wire [CTRL_W-1:0] out_ctrl = row_valid ? row_ctrl : group_ctrl;
  wire out_end = out_ctrl[CTRL_END];
  wire group_result = group_ctrl[CTRL_LAST] & group_ctrl[CTRL_FINAL];
  wire [SPANS-1:0] group_mask = group_result ? LANE0 : {SPANS{1'b0}};
  wire [16*SPANS-1:0] group_value;

  generate
    if (SPANS == 1) begin : g_one_value
      assign group_value = lane0_y;
    end else begin : g_lane0_value
      assign group_value = {{(16 * SPANS - 16) {1'b0}}, lane0_y};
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
