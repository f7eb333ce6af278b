// Bound checker of the correction unit.
module prs_cor_chk #(
    parameter integer TC_W  = 102,
    parameter integer ACC_W = 40
) (
    input wire               clk,
    input wire               rst_n,
    input wire               prs_seq_flush,
    input wire               prs_seq_tc_cor_valid,
    input wire               prs_cor_tc_ready,
    input wire [   TC_W-1:0] prs_seq_tc_cor,
    input wire               prs_dec_of_valid,
    input wire               prs_cor_of_ready,
    input wire [      511:0] prs_dec_of_data,
    input wire               prs_dec_rs_valid,
    input wire               prs_cor_rs_ready,
    input wire [      511:0] prs_dec_rs_data,
    input wire               prs_tbl_qs_valid,
    input wire [        3:0] prs_tbl_qs_chunk,
    input wire               prs_cor_cv_valid,
    input wire               prs_lut_cv_ready,
    input wire [3*ACC_W-1:0] prs_cor_cv_data,
    // internal state
    input wire [        1:0] half_valid,
    input wire [        1:0] half_meta,
    input wire               take_half,
    input wire               write_half,
    input wire               read_half,
    input wire [        3:0] of_count,
    input wire [        5:0] rs_count,
    input wire [        3:0] wr_mo,
    input wire [        5:0] wr_mr,
    input wire               pass_start,
    input wire               issue,
    input wire               op_first,
    input wire               pass_last,
    input wire [        8:0] rd_lrows,
    input wire [        8:0] rd_kw,
    input wire               read_buf,
    input wire [        1:0] slice_full,
    input wire               fill_buf,
    input wire [       11:0] present0,
    input wire [       11:0] present1,
    input wire               release_valid,
    input wire               release_buf,
    input wire [        3:0] reserved,
    input wire [        3:0] out_count,
    input wire               push_s7,
    input wire               bank0_rd,
    input wire               bank1_rd,
    input wire               res_rd,
    input wire               of_wr,
    input wire               rs_wr
);

  localparam integer OUT_DEPTH = 12;
  localparam integer PIPE_DEPTH = 8;  // issue to the output queue

  wire tc_take = prs_seq_tc_cor_valid && prs_cor_tc_ready;
  wire of_take = prs_dec_of_valid && prs_cor_of_ready;
  wire rs_take = prs_dec_rs_valid && prs_cor_rs_ready;

  // RESET
  // Time zero is skipped, because the random initial state is evaluated
  // there before rst_n has applied the reset.
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0)
      !rst_n |-> !prs_cor_cv_valid && !prs_cor_tc_ready && !prs_cor_of_ready && !prs_cor_rs_ready);

  // HANDSHAKES
  // A flush clears the queues on both sides, so it may drop a waiting transfer.
  a_cv_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_cor_cv_valid && !prs_lut_cv_ready && !prs_seq_flush) |=>
      (prs_cor_cv_valid && $stable(
      prs_cor_cv_data
  )));

  a_tc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_seq_tc_cor_valid && !prs_cor_tc_ready && !prs_seq_flush) |=>
      (prs_seq_tc_cor_valid && $stable(
      prs_seq_tc_cor
  )));

  a_of_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_dec_of_valid && !prs_cor_of_ready && !prs_seq_flush) |=>
      (prs_dec_of_valid && $stable(
      prs_dec_of_data
  )));

  a_rs_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (prs_dec_rs_valid && !prs_cor_rs_ready && !prs_seq_flush) |=>
      (prs_dec_rs_valid && $stable(
      prs_dec_rs_data
  )));

  a_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_seq_flush |=> !prs_cor_cv_valid && (reserved == 4'd0) && (half_valid == 2'b00));

  // TILE HALVES
  a_take_free_half :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      tc_take |-> !half_valid[take_half]);

  a_beats_owned :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (of_take || rs_take) |-> (half_valid[write_half] && !half_meta[write_half]));

  a_beat_counts :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      half_valid[write_half] && !half_meta[write_half] |-> (of_count <= wr_mo) && (rs_count <= wr_mr));

  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      issue |-> half_valid[read_half] && half_meta[read_half] && slice_full[read_buf]);

  // STORE PORTS
  a_offset_port :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(of_wr && (bank0_rd || bank1_rd)));

  a_residual_port :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(rs_wr && res_rd));

  // SLICE BUFFERS
  // The table builder has no ready, so a chunk for a buffer whose slice is
  // still in use would overwrite values a pass reads.
  a_slice_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_tbl_qs_valid |-> !slice_full[fill_buf]);

  a_chunk_index :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_tbl_qs_valid |-> (prs_tbl_qs_chunk < 4'd12));

  // Every chunk holding an element below kw must have come before the pass starts.
  wire [11:0] present = read_buf ? present1 : present0;
  reg [11:0] needed;
  integer c;

  always @(*) begin
    for (c = 0; c < 12; c = c + 1) begin
      needed[c] = (32 * c < rd_kw);
    end
  end

  a_slice_complete :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pass_start |-> ((needed & ~present) == 12'd0));

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      release_valid |-> slice_full[release_buf]);

  // COUNTS
  // Lane rows issued in a pass, and lane rows between issue and the output queue.
  reg [8:0] pass_rows;
  reg [15:0] rows_issued;
  reg [15:0] rows_pushed;
  wire [15:0] in_flight = rows_issued - rows_pushed;
  wire row_issue = issue && op_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rows   <= 9'd0;
      rows_issued <= 16'd0;
      rows_pushed <= 16'd0;
    end else if (prs_seq_flush) begin
      pass_rows   <= 9'd0;
      rows_issued <= 16'd0;
      rows_pushed <= 16'd0;
    end else begin
      if (pass_start) begin
        pass_rows <= 9'd0;
      end else if (row_issue) begin
        pass_rows <= pass_rows + 9'd1;
      end
      rows_issued <= rows_issued + {15'd0, row_issue};
      rows_pushed <= rows_pushed + {15'd0, push_s7};
    end
  end

  a_pass_rows :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (issue && pass_last) |-> (pass_rows + {8'd0, op_first} == rd_lrows));

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) in_flight <= 16'(PIPE_DEPTH));

  a_claims :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      {12'd0, reserved} == in_flight + {12'd0, out_count});

  a_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) reserved <= 4'(OUT_DEPTH));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      push_s7 |-> (out_count < 4'(OUT_DEPTH)));

  // COVER
  c_split_row :
  cover property (@(posedge clk) issue && !op_first);
  c_both_slices_full :
  cover property (@(posedge clk) slice_full == 2'b11);
  c_beat_waits_for_read :
  cover property (@(posedge clk) (prs_dec_of_valid || prs_dec_rs_valid) && (bank0_rd || res_rd));
  c_claims_exhausted :
  cover property (@(posedge clk) reserved == 4'(OUT_DEPTH));

endmodule

bind prs_cor prs_cor_chk #(
    .TC_W (PRS_TC_W),
    .ACC_W(ACC_W)
) u_prs_cor_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prs_seq_flush       (prs_seq_flush),
    .prs_seq_tc_cor_valid(prs_seq_tc_cor_valid),
    .prs_cor_tc_ready    (prs_cor_tc_ready),
    .prs_seq_tc_cor      (prs_seq_tc_cor),
    .prs_dec_of_valid    (prs_dec_of_valid),
    .prs_cor_of_ready    (prs_cor_of_ready),
    .prs_dec_of_data     (prs_dec_of_data),
    .prs_dec_rs_valid    (prs_dec_rs_valid),
    .prs_cor_rs_ready    (prs_cor_rs_ready),
    .prs_dec_rs_data     (prs_dec_rs_data),
    .prs_tbl_qs_valid    (prs_tbl_qs_valid),
    .prs_tbl_qs_chunk    (prs_tbl_qs_chunk),
    .prs_cor_cv_valid    (prs_cor_cv_valid),
    .prs_lut_cv_ready    (prs_lut_cv_ready),
    .prs_cor_cv_data     (prs_cor_cv_data),
    .half_valid          (half_valid),
    .half_meta           (half_meta),
    .take_half           (take_half),
    .write_half          (write_half),
    .read_half           (read_half),
    .of_count            (of_count),
    .rs_count            (rs_count),
    .wr_mo               (wr_rec[F_MO+:4]),
    .wr_mr               (wr_rec[F_MR+:6]),
    .pass_start          (pass_start),
    .issue               (issue),
    .op_first            (op_first),
    .pass_last           (pass_last),
    .rd_lrows            (rd_lrows),
    .rd_kw               (rd_kw),
    .read_buf            (read_buf),
    .slice_full          (slice_full),
    .fill_buf            (u_slice.fill_buf),
    .present0            (u_slice.present0),
    .present1            (u_slice.present1),
    .release_valid       (valid_s2 && pass_last_s2),
    .release_buf         (buf_s2),
    .reserved            (reserved),
    .out_count           (u_out.count),
    .push_s7             (push_s7),
    .bank0_rd            (u_meta.u_ofs.bank0_rd),
    .bank1_rd            (u_meta.u_ofs.bank1_rd),
    .res_rd              (u_meta.res_rd),
    .of_wr               (u_meta.u_ofs.wr),
    .rs_wr               (u_meta.rs_wr)
);
