// Dequantize issue: operation register, span returns, pair store and scale reads.
module prs_dq_issue #(
    parameter integer ACC_W        = 32,
    parameter integer SPANS        = 3,
    parameter integer STEP_LAT     = 8,
    parameter integer HAZARD_DEPTH = 30,
    parameter integer ROW_GAP      = 25
) (
    clk,
    rst_n,
    clear,
    op_valid,
    op_ready,
    op_end,
    op_block_end,
    op_group,
    op_spread,
    op_tensor,
    op_first,
    op_last,
    op_word_last,
    op_slot,
    op_half,
    op_token,
    op_row,
    op_mask,
    op_value,
    op_entry,
    op_absmax,
    op_tensor_scale,
    pair_wr,
    pair_wr_addr,
    pair_wr_data,
    sc_rd_en,
    sc_rd_hold,
    sc_rd_slot,
    sc_rd_base,
    f1_valid,
    f1_end,
    f1_block_end,
    f1_group,
    f1_spread,
    f1_last,
    f1_word_last,
    f1_half,
    f1_final,
    f1_resume,
    f1_token,
    f1_row,
    f1_mask,
    f1_first,
    f1_tensor,
    f1_value,
    f1_use,
    f1_absmax,
    f1_tensor_scale,
    f1_pair
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;
  // operations
  input wire op_valid;
  output wire op_ready;
  input wire op_end;
  input wire op_block_end;
  input wire op_group;
  input wire op_spread;
  input wire op_tensor;
  input wire op_first;
  input wire op_last;
  input wire op_word_last;
  input wire [1:0] op_slot;
  input wire op_half;
  input wire [2:0] op_token;
  input wire [7:0] op_row;
  input wire [2:0] op_mask;
  input wire [3*ACC_W-1:0] op_value;
  input wire [9:0] op_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PRS_DQ_BF16_W-1:0] op_absmax;  // the sign bit is always clear
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PRS_DQ_BF16_W-1:0] op_tensor_scale;
  // pair write-back
  input wire pair_wr;
  input wire [7:0] pair_wr_addr;
  input wire [PRS_DQ_PAIR_WORD_W-1:0] pair_wr_data;
  // scale store
  output wire sc_rd_en;
  output wire sc_rd_hold;
  output wire [1:0] sc_rd_slot;
  output wire [9:0] sc_rd_base;
  // F1
  output reg f1_valid;
  output reg f1_end;
  output reg f1_block_end;
  output reg f1_group;
  output reg f1_spread;
  output reg f1_last;
  output reg f1_word_last;
  output reg f1_half;
  output reg f1_final;
  output reg f1_resume;
  output reg [2:0] f1_token;
  output reg [7:0] f1_row;
  output reg [SPANS-1:0] f1_mask;
  output reg f1_first;
  output reg f1_tensor;
  output reg [SPANS*ACC_W-1:0] f1_value;
  output reg [SPANS-1:0] f1_use;
  output reg [14:0] f1_absmax;
  output reg [PRS_DQ_BF16_W-1:0] f1_tensor_scale;
  output wire [SPANS*PRS_DQ_PAIR_W-1:0] f1_pair;

  localparam integer PAIR_W = PRS_DQ_PAIR_W;
  localparam integer WORD_BITS = PRS_DQ_PAIR_WORD_W;
  localparam integer PAIR_RAM_W = 768;
  localparam integer PAIR_RAM_DEPTH = 256;
  localparam integer WORD_W = 8;
  localparam integer GAP_W = $clog2(ROW_GAP + 1);
  localparam integer RET_W = 2 + 2 * ACC_W + 8 + 1 + 10;
  // flags, slot, half, token, row, mask, values, entry, absmax, tensor scale
  localparam integer F0_W = 8 + 2 + 1 + 3 + 8 + 3 + 3 * ACC_W + 10 + 15 + PRS_DQ_BF16_W;

  // F0: ISSUE REGISTER
  reg f0_valid;
  wire f0_end;
  wire f0_block_end;
  wire f0_group;
  wire f0_spread;
  wire f0_tensor;
  wire f0_first;
  wire f0_last;
  wire f0_word_last;
  wire [1:0] f0_slot;
  wire f0_half;
  wire [2:0] f0_token;
  wire [7:0] f0_row;
  wire [2:0] f0_mask;
  wire [3*ACC_W-1:0] f0_value;
  wire [9:0] f0_entry;
  wire [14:0] f0_absmax;
  wire [PRS_DQ_BF16_W-1:0] f0_tensor_scale;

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

  prs_gated_reg #(
      .WIDTH(F0_W)
  ) u_f0_reg (
      .clk(clk),
      .load(op_ready & op_valid),
      .d({
        op_end,
        op_block_end,
        op_group,
        op_spread,
        op_tensor,
        op_first,
        op_last,
        op_word_last,
        op_slot,
        op_half,
        op_token,
        op_row,
        op_mask,
        op_value,
        op_entry,
        op_absmax[14:0],
        op_tensor_scale
      }),
      .q({
        f0_end,
        f0_block_end,
        f0_group,
        f0_spread,
        f0_tensor,
        f0_first,
        f0_last,
        f0_word_last,
        f0_slot,
        f0_half,
        f0_token,
        f0_row,
        f0_mask,
        f0_value,
        f0_entry,
        f0_absmax,
        f0_tensor_scale
      })
  );

  // F1 LOAD
  // With one span per cycle, a group op runs its row's spans one after
  // another. Each later span returns exactly one step latency after the
  // previous one, so it meets that span's sum at the step output, and it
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
  // older tile that writes the same word has written it. The rows of a
  // spread op can reach into the next word.
  wire f0_par = f0_slot[0];
  wire [WORD_W-1:0] f0_word = {f0_token, f0_row[7:3]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] f0_top_row = f0_row + {6'd0, f0_mask[2], f0_mask[1] & ~f0_mask[2]};  // only the word
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] f0_upper_word = {f0_token, f0_top_row[7:3]};
  wire straddle = f0_spread & (f0_upper_word != f0_word);
  wire pair_need = f0_valid & ~f0_end & f0_group & ~f0_first;
  wire load_writes = load & load_group & ~(f0_end & ~ret_due) & ~f0_last & load_final;

  reg [HAZARD_DEPTH-1:0] hz_valid;
  reg [HAZARD_DEPTH-1:0] hz_par;
  reg [WORD_W-1:0] hz_word[0:HAZARD_DEPTH-1];

  reg hazard;
  reg upper_hazard;
  integer h;
  always @(*) begin
    hazard = 1'b0;
    upper_hazard = 1'b0;
    for (h = 0; h < HAZARD_DEPTH; h = h + 1) begin
      if (hz_valid[h] && hz_word[h] == f0_word && hz_par[h] != f0_par) begin
        hazard = 1'b1;
      end
      if (hz_valid[h] && hz_word[h] == f0_upper_word && hz_par[h] != f0_par) begin
        upper_hazard = 1'b1;
      end
    end
  end

  wire read_hazard = hazard | (straddle & upper_hazard);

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
  wire [PAIR_RAM_W-1:0] pair_rdata;

  // A straddling op reads its upper word as it fires and takes its lower
  // word from the held one. A packed pass runs from row 0 in steps of three,
  // so the op before it read or hit that same word, and a packed tile is its
  // row block's last slice, so no write to the word comes between.
  wire pair_hit = pair_tag_valid & (pair_tag == f0_word);
  wire pair_want = pair_need & (~pair_hit | straddle);
  wire [WORD_W-1:0] pair_rd_addr = pair_hit ? f0_upper_word : f0_word;
  // The end op of a pass waits for the pass's returning spans.
  wire stall = (pair_need & (read_hazard | (pair_want & pair_wr))) | (f0_end & ret_busy) |
      (~f0_group & (row_gap != {GAP_W{1'b0}}));
  assign f0_fire = f0_valid & ~stall & ~ret_due;
  wire pair_rd = f0_fire & pair_want;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_tag <= {WORD_W{1'b0}};
      pair_tag_valid <= 1'b0;
    end else if (clear) begin
      pair_tag_valid <= 1'b0;
    end else if (pair_rd) begin
      pair_tag <= pair_rd_addr;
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
      .addr (pair_wr ? pair_wr_addr : pair_rd_addr),
      .wdata({{(PAIR_RAM_W - WORD_BITS) {1'b0}}, pair_wr_data}),
      .rdata(pair_rdata)
  );

  // SCALE READ
  assign sc_rd_en   = (f0_fire & ~f0_end & ~f0_tensor) | ret_due;
  assign sc_rd_hold = ret_busy;
  assign sc_rd_slot = f0_slot;
  assign sc_rd_base = load_entry + {8'd0, load_pos};

  // F1: RAM DATA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else if (clear) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= load;
    end
  end

  reg [2:0] f1_sub;
  reg f1_straddle;

  always @(posedge clk) begin
    f1_end <= f0_end & ~ret_due;
    f1_block_end <= f0_block_end & ~ret_due;
    f1_group <= load_group;
    f1_spread <= f0_spread;
    f1_straddle <= straddle;
    f1_last <= f0_last;
    f1_word_last <= load_word_last;
    f1_half <= f0_half;
    f1_final <= load_final;
    f1_resume <= ret_due;
    f1_token <= f0_token;
    f1_row <= load_row;
    f1_mask <= f0_mask[SPANS-1:0];
    f1_first <= f0_first;
    f1_tensor <= f0_tensor & ~ret_due;
    f1_sub <= load_row[2:0];
    f1_value <= load_value;
    f1_use <= (SPANS == 1) ? {SPANS{1'b1}} : f0_mask[SPANS-1:0];
    f1_absmax <= f0_absmax;
    f1_tensor_scale <= f0_tensor_scale;
  end

  // HELD PAIR WORD
  // The pair store's read data is valid only in the cycle after the read,
  // so it is kept in a register then, and ops that hit the tag later read
  // it from there.
  reg pair_live;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_RAM_W-1:0] pair_live_word = pair_rdata;  // the top bits are padding
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_BITS-1:0] pair_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_live <= 1'b0;
    end else begin
      pair_live <= pair_rd;
    end
  end

  prs_gated_reg #(
      .WIDTH(WORD_BITS)
  ) u_pair_held (
      .clk (clk),
      .load(pair_live),
      .d   (pair_live_word[WORD_BITS-1:0]),
      .q   (pair_held)
  );

  // Lane j holds row f1_row + j. In a straddling op the rows past the word
  // boundary come from the read in flight and the rest from the held word.
  genvar j;
  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_pair
      wire [3:0] position = {1'b0, f1_sub} + j[3:0];
      wire from_live = f1_straddle ? position[3] : pair_live;
      wire [WORD_BITS-1:0] word = from_live ? pair_live_word[WORD_BITS-1:0] : pair_held;
      assign f1_pair[j*PAIR_W+:PAIR_W] = word[position[2:0]*PAIR_W+:PAIR_W];
    end
  endgenerate

endmodule
