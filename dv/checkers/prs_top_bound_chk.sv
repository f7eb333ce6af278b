// Bound checker of the spans, correction entries and dequantize operands that rest on real neighbours.
module prs_top_bound_chk #(
    parameter integer BUILD_R = 0,
    parameter integer ACC_W   = 32,
    parameter integer SUM_W   = 32,
    parameter integer PART_W  = 17
) (
    input wire               clk,
    input wire               rst_n,
    // array
    input wire               valid_s6,
    input wire               group_s6,
    input wire [3*SUM_W-1:0] correction_s6,
    input wire               valid_s7,
    input wire [ PART_W-1:0] part_0_s7,
    input wire [ PART_W-1:0] part_1_s7,
    input wire [ PART_W-1:0] part_2_s7,
    input wire               group_s7,
    input wire               prs_lut_sp_valid,
    input wire [        2:0] prs_lut_sp_mask,
    input wire [3*ACC_W-1:0] prs_lut_sp_value,
    // dequantize
    input wire               op_fire,
    input wire [        2:0] op_mask,
    input wire [3*ACC_W-1:0] op_value,
    input wire               tile_group
);

  localparam integer FRAC_W = (BUILD_R != 0) ? 9 : 0;
  localparam longint UNIT = longint'(1) << FRAC_W;
  localparam longint Q_MAX = 127;
  localparam longint TOKEN_MAX = 32768 * Q_MAX;
  localparam longint GROUP_Q_MAX = 128 * Q_MAX;
  localparam longint SLICE_RESIDUALS = 4 * 448 * Q_MAX;  // four residuals of one row and slice
  localparam longint ROW_ENTRY_MAX = (2 * TOKEN_MAX + SLICE_RESIDUALS) * UNIT;
  localparam longint GROUP_ENTRY_MAX = (2 * GROUP_Q_MAX + SLICE_RESIDUALS) * UNIT;
  localparam longint ROW_PART_MAX = 96 * 4 * Q_MAX * UNIT + ROW_ENTRY_MAX;
  localparam longint GROUP_MAX_D = GROUP_Q_MAX;
  localparam longint GROUP_MAX_R = (3 * GROUP_Q_MAX + SLICE_RESIDUALS) * UNIT;
  localparam longint ROW_MAX_D = TOKEN_MAX;
  localparam longint ROW_MAX_R = (3 * TOKEN_MAX + 86 * SLICE_RESIDUALS) * UNIT;
  localparam longint GROUP_MAX = (BUILD_R != 0) ? GROUP_MAX_R : GROUP_MAX_D;
  localparam longint ROW_MAX = (BUILD_R != 0) ? ROW_MAX_R : ROW_MAX_D;

  function automatic bit bounded(input longint number, input longint bound);
    return (number <= bound) && (number >= -bound);
  endfunction

  genvar position;

  // BUILD R CORRECTION ENTRIES AND SLICE PARTS
  generate
    if (BUILD_R != 0) begin : g_correct
      wire [PART_W-1:0] parts[0:2];
      assign parts[0] = part_0_s7;
      assign parts[1] = part_1_s7;
      assign parts[2] = part_2_s7;

      for (position = 0; position < 3; position = position + 1) begin : g_third
        wire [SUM_W-1:0] entry = correction_s6[position*SUM_W+:SUM_W];

        a_entry_bound :
        assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_s6 |-> bounded(
            longint'($signed(entry)), group_s6 ? GROUP_ENTRY_MAX : ROW_ENTRY_MAX
        ));

        a_part_bound :
        assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_s7 |-> bounded(
            longint'($signed(parts[position])), group_s7 ? GROUP_MAX_R : ROW_PART_MAX
        ));
      end
    end else begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */  // build D has no corrections
      wire unused_parts = |{valid_s6, group_s6, correction_s6, valid_s7, part_0_s7, part_1_s7,
                            part_2_s7};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // SPANS AND DEQUANTIZE OPERANDS
  generate
    for (position = 0; position < 3; position = position + 1) begin : g_position
      wire [ACC_W-1:0] span = prs_lut_sp_value[position*ACC_W+:ACC_W];
      wire [ACC_W-1:0] operand = op_value[position*ACC_W+:ACC_W];

      a_span_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          (prs_lut_sp_valid && prs_lut_sp_mask[position]) |->
          bounded(
          longint'($signed(span)), $past(group_s7, 2) ? GROUP_MAX : ROW_MAX
      ));

      a_operand_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          (op_fire && op_mask[position]) |->
          bounded(
          longint'($signed(operand)), tile_group ? GROUP_MAX : ROW_MAX
      ));
    end
  endgenerate

endmodule

bind prs_top prs_top_bound_chk #(
    .BUILD_R(BUILD_R),
    .ACC_W  (ACC_W),
    .SUM_W  ((BUILD_R != 0) ? 26 + PRS_ACC_FRAC_R : ACC_W),
    .PART_W ((BUILD_R != 0) ? ACC_W : PRS_THIRD_SUM_W + 2)
) u_prs_top_bound_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_s6        (u_lut.u_acc.valid_s6),
    .group_s6        (u_lut.u_acc.group_s6),
    .correction_s6   (u_lut.u_acc.correction_s6),
    .valid_s7        (u_lut.u_acc.valid_s7),
    .part_0_s7       (u_lut.u_acc.part_s7[0]),
    .part_1_s7       (u_lut.u_acc.part_s7[1]),
    .part_2_s7       (u_lut.u_acc.part_s7[2]),
    .group_s7        (u_lut.u_acc.group_s7),
    .prs_lut_sp_valid(prs_lut_sp_valid),
    .prs_lut_sp_mask (prs_lut_sp_mask),
    .prs_lut_sp_value(prs_lut_sp_value),
    .op_fire         (u_dq.op_fire),
    .op_mask         (u_dq.op_mask),
    .op_value        (u_dq.op_value),
    .tile_group      (u_dq.tile_group)
);
