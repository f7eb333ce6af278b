// Lookup-accumulate array: tile buffer, table lookups, adder trees and spans.
module prs_lut #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96
) (
    clk,
    rst_n,
    prs_seq_tc_lut_valid,
    prs_lut_tc_ready,
    prs_seq_tc_lut,
    prs_dec_lr_valid,
    prs_lut_lr_ready,
    prs_dec_lr_data,
    prs_tbl_tw_valid,
    prs_tbl_tw_lane,
    prs_tbl_tw_rep,
    prs_tbl_tw_data,
    prs_tbl_tdone,
    prs_lut_trel,
    prs_lut_sp_valid,
    prs_lut_sp_mask,
    prs_lut_sp_value,
    prs_lut_sp_row,
    prs_lut_sp_token,
    prs_lut_sp_end,
    prs_dq_credit,
    prs_cor_cv_valid,
    prs_lut_cv_ready,
    prs_cor_cv_data,
    prs_seq_flush
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = (BUILD_R != 0) ? PRS_ACC_W_R : PRS_ACC_W_D;
  localparam integer FRAC_W = (BUILD_R != 0) ? PRS_ACC_FRAC_R : 0;
  // A build R row sum stays under 2^25 in magnitude, so 26 integer bits and
  // the fraction hold every sum and correction entry inside the array.
  localparam integer SUM_W = (BUILD_R != 0) ? 26 + FRAC_W : ACC_W;
  localparam integer LANE_W = 7;
  localparam integer ROW_W = 8;
  localparam integer ACC_ADDR_W = 8;
  localparam integer QUARTERS = PRS_SLICE_GROUPS / LANES;  // passes per tile and token
  localparam integer USED_W = LANES * PRS_GROUP_W;  // lane row bits of one pass

  input wire clk;
  input wire rst_n;

  input wire prs_seq_tc_lut_valid;
  output wire prs_lut_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_lut;

  input wire prs_dec_lr_valid;
  output wire prs_lut_lr_ready;
  input wire [PRS_LROW_W-1:0] prs_dec_lr_data;

  input wire prs_tbl_tw_valid;
  input wire [LANE_W-1:0] prs_tbl_tw_lane;
  input wire prs_tbl_tw_rep;
  input wire [PRS_TBL_DATA_W-1:0] prs_tbl_tw_data;
  input wire prs_tbl_tdone;
  output wire prs_lut_trel;

  output wire prs_lut_sp_valid;
  output wire [2:0] prs_lut_sp_mask;
  output wire [3*ACC_W-1:0] prs_lut_sp_value;
  output wire [23:0] prs_lut_sp_row;
  output wire [2:0] prs_lut_sp_token;
  output wire prs_lut_sp_end;
  input wire prs_dq_credit;

  input wire prs_cor_cv_valid;
  output wire prs_lut_cv_ready;
  input wire [3*ACC_W-1:0] prs_cor_cv_data;

  input wire prs_seq_flush;

  // LAYOUT CHECK
  // Lane thirds and quarter tables are laid out for 96 and 24 lanes only. The
  // undefined module stops elaboration for any other value.
  generate
    if ((LANES != PRS_SLICE_GROUPS) && (LANES * 4 != PRS_SLICE_GROUPS)) begin : g_lanes_check
      prs_lut_lanes_unsupported u_lanes_check ();
    end
  endgenerate

  // CORRECTION ENTRIES
  // Build D has no correction unit, so every lane row may enter without one.
  localparam integer CORRECT = (BUILD_R != 0) ? 1 : 0;
  wire               prs_lut_cv_ok;
  wire               prs_lut_cv_take;
  wire [3*SUM_W-1:0] prs_lut_cv_s5;

  generate
    if (CORRECT != 0) begin : g_cv
      prs_lut_cv #(
          .ACC_W(ACC_W),
          .SUM_W(SUM_W)
      ) u_cv (
          .clk             (clk),
          .rst_n           (rst_n),
          .prs_seq_flush   (prs_seq_flush),
          .prs_cor_cv_valid(prs_cor_cv_valid),
          .prs_lut_cv_ready(prs_lut_cv_ready),
          .prs_cor_cv_data (prs_cor_cv_data),
          .prs_lut_cv_ok   (prs_lut_cv_ok),
          .prs_lut_cv_take (prs_lut_cv_take),
          .prs_lut_cv_s5   (prs_lut_cv_s5)
      );
    end else begin : g_no_cv
      assign prs_lut_cv_ready = 1'b1;
      assign prs_lut_cv_ok    = 1'b1;
      assign prs_lut_cv_s5    = {(3 * SUM_W) {1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */  // no correction unit in build D
      wire unused_cv = |{prs_cor_cv_valid, prs_cor_cv_data, prs_lut_cv_take};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // CONTROL
  wire                  prs_lut_wr_push;
  wire                  prs_lut_wr_half;
  wire [     ROW_W-1:0] prs_lut_wr_row;
  wire                  prs_lut_wr_room;
  wire                  prs_lut_wr_done;
  wire                  prs_lut_wr_done_half;
  wire                  prs_lut_rd_valid_s1;
  wire                  prs_lut_rd_half_s1;
  wire [     ROW_W-1:0] prs_lut_rd_row_s1;
  wire [           1:0] prs_lut_quarter_s2;
  wire                  prs_lut_load;
  wire                  prs_lut_valid_s5;
  wire                  prs_lut_emit_s5;
  wire                  prs_lut_end_s5;
  wire [           2:0] prs_lut_mask_s5;
  wire                  prs_lut_group_s5;
  wire                  prs_lut_packed_s5;
  wire                  prs_lut_start_s5;
  wire [           1:0] prs_lut_quarter_s5;
  wire [           2:0] prs_lut_token_s5;
  wire [           7:0] prs_lut_rb_s5;
  wire [     ROW_W-1:0] prs_lut_r0_s5;
  wire [           2:0] prs_lut_lane0_s5;
  wire [           1:0] prs_lut_nrows_s5;
  wire                  prs_lut_new_a_s5;
  wire                  prs_lut_straddle_s5;
  wire                  prs_lut_write_a_s5;
  wire                  prs_lut_write_b_s5;
  wire                  prs_lut_read_s5;
  wire [ACC_ADDR_W-1:0] prs_lut_addr_a_s5;
  wire [ACC_ADDR_W-1:0] prs_lut_addr_b_s5;

  prs_lut_ctrl #(
      .TC_W      (PRS_TC_W),
      .QUARTERS  (QUARTERS),
      .CREDITS   (PRS_DQ_CREDITS),
      .ROW_W     (ROW_W),
      .ACC_ADDR_W(ACC_ADDR_W),
      .CORRECT   (CORRECT)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_flush       (prs_seq_flush),
      .prs_seq_tc_lut_valid(prs_seq_tc_lut_valid),
      .prs_lut_tc_ready    (prs_lut_tc_ready),
      .prs_seq_tc_lut      (prs_seq_tc_lut),
      .prs_dec_lr_valid    (prs_dec_lr_valid),
      .prs_lut_lr_ready    (prs_lut_lr_ready),
      .prs_lut_wr_push     (prs_lut_wr_push),
      .prs_lut_wr_half     (prs_lut_wr_half),
      .prs_lut_wr_row      (prs_lut_wr_row),
      .prs_lut_wr_room     (prs_lut_wr_room),
      .prs_lut_wr_done     (prs_lut_wr_done),
      .prs_lut_wr_done_half(prs_lut_wr_done_half),
      .prs_lut_rd_valid_s1 (prs_lut_rd_valid_s1),
      .prs_lut_rd_half_s1  (prs_lut_rd_half_s1),
      .prs_lut_rd_row_s1   (prs_lut_rd_row_s1),
      .prs_lut_quarter_s2  (prs_lut_quarter_s2),
      .prs_tbl_tdone       (prs_tbl_tdone),
      .prs_lut_trel        (prs_lut_trel),
      .prs_lut_load        (prs_lut_load),
      .prs_dq_credit       (prs_dq_credit),
      .prs_lut_cv_ok       (prs_lut_cv_ok),
      .prs_lut_cv_take     (prs_lut_cv_take),
      .prs_lut_valid_s5    (prs_lut_valid_s5),
      .prs_lut_emit_s5     (prs_lut_emit_s5),
      .prs_lut_end_s5      (prs_lut_end_s5),
      .prs_lut_mask_s5     (prs_lut_mask_s5),
      .prs_lut_group_s5    (prs_lut_group_s5),
      .prs_lut_packed_s5   (prs_lut_packed_s5),
      .prs_lut_start_s5    (prs_lut_start_s5),
      .prs_lut_quarter_s5  (prs_lut_quarter_s5),
      .prs_lut_token_s5    (prs_lut_token_s5),
      .prs_lut_rb_s5       (prs_lut_rb_s5),
      .prs_lut_r0_s5       (prs_lut_r0_s5),
      .prs_lut_lane0_s5    (prs_lut_lane0_s5),
      .prs_lut_nrows_s5    (prs_lut_nrows_s5),
      .prs_lut_new_a_s5    (prs_lut_new_a_s5),
      .prs_lut_straddle_s5 (prs_lut_straddle_s5),
      .prs_lut_write_a_s5  (prs_lut_write_a_s5),
      .prs_lut_write_b_s5  (prs_lut_write_b_s5),
      .prs_lut_read_s5     (prs_lut_read_s5),
      .prs_lut_addr_a_s5   (prs_lut_addr_a_s5),
      .prs_lut_addr_b_s5   (prs_lut_addr_b_s5)
  );

  // TILE BUFFER
  wire [USED_W-1:0] prs_lut_used_s2;

  prs_lut_tilebuf #(
      .LROW_W(PRS_LROW_W),
      .USED_W(USED_W),
      .ROW_W (ROW_W)
  ) u_tilebuf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_flush       (prs_seq_flush),
      .prs_lut_wr_push     (prs_lut_wr_push),
      .prs_lut_wr_half     (prs_lut_wr_half),
      .prs_lut_wr_row      (prs_lut_wr_row),
      .prs_lut_wr_data     (prs_dec_lr_data),
      .prs_lut_wr_room     (prs_lut_wr_room),
      .prs_lut_wr_done     (prs_lut_wr_done),
      .prs_lut_wr_done_half(prs_lut_wr_done_half),
      .prs_lut_rd_valid_s1 (prs_lut_rd_valid_s1),
      .prs_lut_rd_half_s1  (prs_lut_rd_half_s1),
      .prs_lut_rd_row_s1   (prs_lut_rd_row_s1),
      .prs_lut_quarter_s2  (prs_lut_quarter_s2),
      .prs_lut_rd_data_s2  (prs_lut_used_s2)
  );

  // GROUP DECODE
  localparam integer INDEX_W = 6;
  wire [LANES*INDEX_W-1:0] prs_lut_index_s3;
  wire [        LANES-1:0] prs_lut_neg_s3;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      prs_lut_lane #(
          .INDEX_W(INDEX_W)
      ) u_lane (
          .clk             (clk),
          .prs_lut_group_s2(prs_lut_used_s2[lane*PRS_GROUP_W+:PRS_GROUP_W]),
          .prs_lut_index_s3(prs_lut_index_s3[lane*INDEX_W+:INDEX_W]),
          .prs_lut_neg_s3  (prs_lut_neg_s3[lane])
      );
    end
  endgenerate

  // TABLES
  wire [LANES*PRS_TBL_VAL_W-1:0] prs_lut_lookup_s4;

  prs_lut_tables #(
      .LANES    (LANES),
      .REPLICATE((QUARTERS == 1) ? 1 : 0),
      .LANE_W   (LANE_W),
      .VAL_W    (PRS_TBL_VAL_W),
      .DATA_W   (PRS_TBL_DATA_W),
      .INDEX_W  (INDEX_W)
  ) u_tables (
      .clk              (clk),
      .prs_tbl_tw_valid (prs_tbl_tw_valid),
      .prs_tbl_tw_lane  (prs_tbl_tw_lane),
      .prs_tbl_tw_rep   (prs_tbl_tw_rep),
      .prs_tbl_tw_data  (prs_tbl_tw_data),
      .prs_lut_load     (prs_lut_load),
      .prs_lut_index_s3 (prs_lut_index_s3),
      .prs_lut_neg_s3   (prs_lut_neg_s3),
      .prs_lut_lookup_s4(prs_lut_lookup_s4)
  );

  // ADDER TREES
  localparam integer THIRD_LANES = LANES / 3;
  localparam integer THIRD_VALS_W = THIRD_LANES * PRS_TBL_VAL_W;
  wire [3*PRS_THIRD_SUM_W-1:0] prs_lut_third_s6;

  genvar third;
  generate
    for (third = 0; third < 3; third = third + 1) begin : g_third
      prs_lut_tree #(
          .COUNT(THIRD_LANES),
          .IN_W (PRS_TBL_VAL_W),
          .SUM_W(PRS_THIRD_SUM_W)
      ) u_tree (
          .clk              (clk),
          .prs_lut_lookup_s4(prs_lut_lookup_s4[third*THIRD_VALS_W+:THIRD_VALS_W]),
          .prs_lut_third_s6 (prs_lut_third_s6[third*PRS_THIRD_SUM_W+:PRS_THIRD_SUM_W])
      );
    end
  endgenerate

  // ACCUMULATE AND SPANS
  prs_lut_acc #(
      .ACC_W     (ACC_W),
      .SUM_W     (SUM_W),
      .QUARTERS  (QUARTERS),
      .FRAC_W    (FRAC_W),
      .THIRD_W   (PRS_THIRD_SUM_W),
      .ROW_W     (ROW_W),
      .ACC_ADDR_W(ACC_ADDR_W),
      .CORRECT   (CORRECT)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .prs_seq_flush      (prs_seq_flush),
      .prs_lut_valid_s5   (prs_lut_valid_s5),
      .prs_lut_emit_s5    (prs_lut_emit_s5),
      .prs_lut_end_s5     (prs_lut_end_s5),
      .prs_lut_mask_s5    (prs_lut_mask_s5),
      .prs_lut_group_s5   (prs_lut_group_s5),
      .prs_lut_packed_s5  (prs_lut_packed_s5),
      .prs_lut_start_s5   (prs_lut_start_s5),
      .prs_lut_quarter_s5 (prs_lut_quarter_s5),
      .prs_lut_token_s5   (prs_lut_token_s5),
      .prs_lut_rb_s5      (prs_lut_rb_s5),
      .prs_lut_r0_s5      (prs_lut_r0_s5),
      .prs_lut_lane0_s5   (prs_lut_lane0_s5),
      .prs_lut_nrows_s5   (prs_lut_nrows_s5),
      .prs_lut_new_a_s5   (prs_lut_new_a_s5),
      .prs_lut_straddle_s5(prs_lut_straddle_s5),
      .prs_lut_write_a_s5 (prs_lut_write_a_s5),
      .prs_lut_write_b_s5 (prs_lut_write_b_s5),
      .prs_lut_read_s5    (prs_lut_read_s5),
      .prs_lut_addr_a_s5  (prs_lut_addr_a_s5),
      .prs_lut_addr_b_s5  (prs_lut_addr_b_s5),
      .prs_lut_third_s6   (prs_lut_third_s6),
      .prs_lut_cv_s5      (prs_lut_cv_s5),
      .prs_lut_sp_valid   (prs_lut_sp_valid),
      .prs_lut_sp_mask    (prs_lut_sp_mask),
      .prs_lut_sp_value   (prs_lut_sp_value),
      .prs_lut_sp_row     (prs_lut_sp_row),
      .prs_lut_sp_token   (prs_lut_sp_token),
      .prs_lut_sp_end     (prs_lut_sp_end)
  );

endmodule
