// Bound checker of the array's lookups, adder trees, slice parts and row accumulators.
module prs_lut_bound_chk #(
    parameter integer LANES   = 96,
    parameter integer ACC_W   = 32,
    parameter integer SUM_W   = 32,
    parameter integer FRAC_W  = 0,
    parameter integer CORRECT = 0,
    parameter integer VAL_W   = 10,
    parameter integer THIRD_W = 15,
    parameter integer PART_W  = 17,
    parameter integer INDEX_W = 6
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [LANES*INDEX_W-1:0] prs_lut_index_s3,
    input wire [  LANES*VAL_W-1:0] prs_lut_lookup_s4,
    input wire                     prs_lut_valid_s5,
    input wire [    3*THIRD_W-1:0] prs_lut_sum_s5,
    input wire [    3*THIRD_W-1:0] prs_lut_carry_s5,
    input wire [    3*THIRD_W-1:0] prs_lut_third_s6,
    input wire                     valid_s7,
    input wire                     packed_s6,
    input wire                     group_s6,
    input wire [       PART_W-1:0] part_0_s7,
    input wire [       PART_W-1:0] part_1_s7,
    input wire [       PART_W-1:0] part_2_s7,
    input wire                     direct_s7,
    input wire [      8*SUM_W-1:0] current_word,
    input wire                     ram_we,
    input wire [      8*SUM_W-1:0] ram_wdata,
    input wire                     prs_lut_sp_valid,
    input wire [              2:0] prs_lut_sp_mask,
    input wire [      3*ACC_W-1:0] prs_lut_sp_value,
    input wire                     group_s7
);

  localparam longint INDEX_MAX = 40;  // entries of a table
  localparam longint ENTRY_MAX = 4 * 127;
  localparam integer THIRD_LANES = LANES / 3;
  localparam integer PART_LANES = (LANES < 32) ? LANES : 32;  // lanes of one third in a pass
  localparam longint THIRD_MAX = longint'(THIRD_LANES) * ENTRY_MAX;  // 16,256 at 96 lanes
  localparam longint ROW_PART_MAX = longint'(LANES) * ENTRY_MAX;  // 48,768 at 96 lanes
  localparam longint THIRD_PART_MAX = longint'(PART_LANES) * ENTRY_MAX;
  localparam longint GROUP_MAX_D = 128 * 127;
  localparam longint ROW_MAX_D = 32768 * 127;
  // |W + o| <= 3 on 32,768 elements, and four residuals of 448 in each of 86 slices
  localparam longint ROW_MAX_R = (3 * 32768 * 127 + 86 * 4 * 448 * 127) * (longint'(1) << FRAC_W);
  localparam longint ROW_MAX = (CORRECT != 0) ? ROW_MAX_R : ROW_MAX_D;

  function automatic bit bounded(input longint number, input longint bound);
    return (number <= bound) && (number >= -bound);
  endfunction

  function automatic bit lookups_fit(input logic [LANES*VAL_W-1:0] lookups, input int first,
                                     input int count);
    for (int lane = first; lane < first + count; lane++) begin
      if (!bounded(longint'($signed(lookups[lane*VAL_W+:VAL_W])), ENTRY_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit indices_fit(input logic [LANES*INDEX_W-1:0] indices);
    for (int lane = 0; lane < LANES; lane++) begin
      if (longint'(indices[lane*INDEX_W+:INDEX_W]) > INDEX_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit word_fits(input logic [8*SUM_W-1:0] word);
    for (int row = 0; row < 8; row++) begin
      if (!bounded(longint'($signed(word[row*SUM_W+:SUM_W])), ROW_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // LOOKUPS
  // Every group code decodes to a stored entry or zero, whatever the lane row holds.
  a_index_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) indices_fit(prs_lut_index_s3));

  a_lookup_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_lut_valid_s5 |-> $past(
      lookups_fit(prs_lut_lookup_s4, 0, LANES)
  ));

  // ADDER TREES
  // The trees have no valid, so each stage is checked whenever the lookups
  // it was formed from were in range. The carry-save pair stands for every
  // 3:2 layer above it, because each layer keeps the same sum.
  reg [2:0] inputs_fit_s5;
  reg [2:0] inputs_fit_s6;
  reg       update_s8;  // the current word took a lane row

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inputs_fit_s5 <= 3'b000;
      inputs_fit_s6 <= 3'b000;
      update_s8     <= 1'b0;
    end else begin
      inputs_fit_s5 <= {
        lookups_fit(prs_lut_lookup_s4, 2 * LANES / 3, LANES / 3),
        lookups_fit(prs_lut_lookup_s4, LANES / 3, LANES / 3),
        lookups_fit(prs_lut_lookup_s4, 0, LANES / 3)
      };
      inputs_fit_s6 <= inputs_fit_s5;
      update_s8 <= valid_s7 && !direct_s7;
    end
  end

  genvar third;
  generate
    for (third = 0; third < 3; third = third + 1) begin : g_third
      wire [THIRD_W-1:0] pair = prs_lut_sum_s5[third*THIRD_W+:THIRD_W]
          + prs_lut_carry_s5[third*THIRD_W+:THIRD_W];
      wire [THIRD_W-1:0] sum = prs_lut_third_s6[third*THIRD_W+:THIRD_W];

      a_pair_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          inputs_fit_s5[third] |-> bounded(
          longint'($signed(pair)), THIRD_MAX
      ));

      a_third_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          inputs_fit_s6[third] |-> bounded(
          longint'($signed(sum)), THIRD_MAX
      ));
    end
  endgenerate

  // BUILD D SLICE PARTS
  // Build R parts carry the correction entries, whose bound rests on the
  // real correction unit, so the top-level bound checker takes them.
  generate
    if (CORRECT == 0) begin : g_parts
      a_row_part_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (valid_s7 && !$past(
          packed_s6 || group_s6
      )) |-> bounded(
          longint'($signed(part_0_s7)), ROW_PART_MAX
      ));

      a_third_part_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_s7 |-> (!$past(
          packed_s6 || group_s6
      ) || bounded(
          longint'($signed(part_0_s7)), THIRD_PART_MAX
      )) && bounded(
          longint'($signed(part_1_s7)), THIRD_PART_MAX
      ) && bounded(
          longint'($signed(part_2_s7)), THIRD_PART_MAX
      ));
    end else begin : g_no_parts
      /* verilator lint_off UNUSEDSIGNAL */  // build R parts are checked at the top
      wire unused_parts = |{packed_s6, group_s6, part_0_s7, part_1_s7, part_2_s7, group_s7};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ROW ACCUMULATORS
  // Every row of a written word is a started sum or zero.
  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ram_we |-> word_fits(
      ram_wdata
  ));

  a_current_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) update_s8 |-> word_fits(
      current_word
  ));

  // SPANS
  genvar position;
  generate
    for (position = 0; position < 3; position = position + 1) begin : g_position
      wire [ACC_W-1:0] value = prs_lut_sp_value[position*ACC_W+:ACC_W];
      wire live = prs_lut_sp_valid && prs_lut_sp_mask[position];

      a_span_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) live |-> bounded(
          longint'($signed(value)), ROW_MAX
      ));

      if (CORRECT == 0) begin : g_group
        a_group_span_bound :
        assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (live && $past(
            group_s7, 2
        )) |-> bounded(
            longint'($signed(value)), GROUP_MAX_D
        ));
      end
    end
  endgenerate

endmodule

bind prs_lut prs_lut_bound_chk #(
    .LANES  (LANES),
    .ACC_W  (ACC_W),
    .SUM_W  (SUM_W),
    .FRAC_W (FRAC_W),
    .CORRECT(CORRECT),
    .VAL_W  (PRS_TBL_VAL_W),
    .THIRD_W(PRS_THIRD_SUM_W),
    .PART_W ((CORRECT != 0) ? ACC_W : PRS_THIRD_SUM_W + 2),
    .INDEX_W(INDEX_W)
) u_prs_lut_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .prs_lut_index_s3(prs_lut_index_s3),
    .prs_lut_lookup_s4(prs_lut_lookup_s4),
    .prs_lut_valid_s5(prs_lut_valid_s5),
    .prs_lut_sum_s5({
      g_third[2].u_tree.prs_lut_sum_s5,
      g_third[1].u_tree.prs_lut_sum_s5,
      g_third[0].u_tree.prs_lut_sum_s5
    }),
    .prs_lut_carry_s5({
      g_third[2].u_tree.prs_lut_carry_s5,
      g_third[1].u_tree.prs_lut_carry_s5,
      g_third[0].u_tree.prs_lut_carry_s5
    }),
    .prs_lut_third_s6(prs_lut_third_s6),
    .valid_s7(u_acc.valid_s7),
    .packed_s6(u_acc.packed_s6),
    .group_s6(u_acc.group_s6),
    .part_0_s7(u_acc.part_s7[0]),
    .part_1_s7(u_acc.part_s7[1]),
    .part_2_s7(u_acc.part_s7[2]),
    .direct_s7(u_acc.direct_s7),
    .current_word(u_acc.current_word),
    .ram_we(u_acc.ram_we),
    .ram_wdata(u_acc.ram_wdata),
    .prs_lut_sp_valid(prs_lut_sp_valid),
    .prs_lut_sp_mask(prs_lut_sp_mask),
    .prs_lut_sp_value(prs_lut_sp_value),
    .group_s7(u_acc.group_s7)
);
