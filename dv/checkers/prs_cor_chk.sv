// Bound checker of the correction unit.
module prs_cor_chk #(
    parameter integer TC_W         = 102,
    parameter integer ACC_W        = 40,
    parameter integer TC_SLOT      = 0,
    parameter integer TC_JOB_FIRST = 76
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
    input wire               rs_wr,
    // operands and reads with no reset
    input wire               valid_s1,
    input wire               slot_s1,
    input wire               tensor_s1,
    input wire [        2:0] ofs_en_s1,
    input wire               wr_slot,
    input wire               wr_job_first,
    input wire               wr_tensor,
    input wire               op_ofs_ram,
    input wire [        2:0] op_ofs_en,
    input wire [        9:0] ofs_base,
    input wire               rd_resid,
    input wire [        5:0] res_beat,
    input wire               valid_s2,
    input wire               buf_s2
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

  // PASS OPERANDS
  // Each slice buffer's operands are loaded when its pass starts and read
  // at s2, and have no reset. They must not be reloaded before the buffer's
  // previous pass has released it.
  reg [1:0] mult_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_loaded <= 2'b00;
    end else if (prs_seq_flush) begin
      mult_loaded <= 2'b00;
    end else begin
      if (release_valid) begin
        mult_loaded[release_buf] <= 1'b0;
      end
      if (pass_start) begin
        mult_loaded[read_buf] <= 1'b1;
      end
    end
  end

  a_mult_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pass_start |-> !mult_loaded[read_buf]);

  a_mult_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      valid_s2 |-> mult_loaded[buf_s2]);

  // PER-TENSOR OFFSETS
  // The offset of a per-tensor job is kept by slot without reset. It is
  // written from the first offset beat of the job's first tile, and a new
  // job of the slot takes it again from its own first tile.
  wire tc_slot = prs_seq_tc_cor[TC_SLOT];
  wire tc_job_first = prs_seq_tc_cor[TC_JOB_FIRST];
  wire tensor_write = of_take && (of_count == 4'd0) && wr_job_first && wr_tensor;
  reg [1:0] tensor_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tensor_written <= 2'b00;
    end else if (prs_seq_flush) begin
      tensor_written <= 2'b00;
    end else begin
      if (tensor_write) begin
        tensor_written[wr_slot] <= 1'b1;
      end
      if (tc_take && tc_job_first) begin
        tensor_written[tc_slot] <= 1'b0;
      end
    end
  end

  a_tensor_offset_written :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (valid_s1 && tensor_s1 && (ofs_en_s1 != 3'd0)) |-> tensor_written[slot_s1]);

  // STORE WORDS WRITTEN
  // The offset and residual RAMs have no reset, so every beat a lane row
  // reads must have been written for the tile in that half. A half's beats
  // are forgotten when it takes its next tile.
  reg [15:0] of_written[0:1];
  reg [63:0] rs_written[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      of_written[0] <= 16'd0;
      of_written[1] <= 16'd0;
      rs_written[0] <= 64'd0;
      rs_written[1] <= 64'd0;
    end else if (prs_seq_flush) begin
      of_written[0] <= 16'd0;
      of_written[1] <= 16'd0;
      rs_written[0] <= 64'd0;
      rs_written[1] <= 64'd0;
    end else begin
      if (tc_take) begin
        of_written[take_half] <= 16'd0;
        rs_written[take_half] <= 64'd0;
      end
      if (of_take) begin
        of_written[write_half][of_count] <= 1'b1;
      end
      if (rs_take) begin
        rs_written[write_half][rs_count] <= 1'b1;
      end
    end
  end

  reg offsets_written;
  reg [3:0] beat;  // 64 offsets to a beat
  integer e;

  always @(*) begin
    offsets_written = 1'b1;
    for (e = 0; e < 3; e = e + 1) begin
      beat = 4'((ofs_base + 10'(e)) >> 6);
      if (op_ofs_en[e] && !of_written[read_half][beat]) begin
        offsets_written = 1'b0;
      end
    end
  end

  a_offset_written :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (issue && op_ofs_ram) |-> offsets_written);

  a_residual_written :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (issue && rd_resid) |-> rs_written[read_half][res_beat]);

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
    .TC_W        (PRS_TC_W),
    .ACC_W       (ACC_W),
    .TC_SLOT     (PRS_TC_SLOT),
    .TC_JOB_FIRST(PRS_TC_JOB_FIRST)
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
    .rs_wr               (u_meta.rs_wr),
    .valid_s1            (valid_s1),
    .slot_s1             (slot_s1),
    .tensor_s1           (tensor_s1),
    .ofs_en_s1           (ofs_en_s1),
    .wr_slot             (wr_rec[F_SLOT]),
    .wr_job_first        (wr_rec[F_JOB_FIRST]),
    .wr_tensor           (wr_rec[F_TENSOR]),
    .op_ofs_ram          (op_ofs_ram),
    .op_ofs_en           (op_ofs_en),
    .ofs_base            (ofs_base),
    .rd_resid            (rd_resid),
    .res_beat            (res_beat),
    .valid_s2            (valid_s2),
    .buf_s2              (buf_s2)
);

// The token sums are written in the activation unit, so this checker binds to
// the top level, which sees both units.
/* verilator lint_off DECLFILENAME */
module prs_cor_tsum_chk #(
    parameter integer       BUILD_R      = 1,
    parameter integer       TC_W         = 102,
    parameter integer       TC_SLOT      = 0,
    parameter integer       TC_SMODE     = 68,
    parameter integer       TC_BATCH     = 70,
    parameter integer       TC_JOB_FIRST = 76,
    parameter         [1:0] SCALE_GROUP  = 2'd2,
    parameter integer       TSUM_W       = 24
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 prs_seq_flush,
    input wire                 prs_act_accept,
    input wire                 prs_seq_act_slot,
    input wire                 tsum_write,
    input wire [          3:0] tsum_index,
    input wire [16*TSUM_W-1:0] prs_act_tsum,
    input wire                 prs_seq_tc_cor_valid,
    input wire                 prs_cor_tc_ready,
    input wire [     TC_W-1:0] prs_seq_tc_cor
);

  localparam integer JOB_W = 8;  // jobs of a slot, counted alike on both sides

  // The correction unit exists only in build R, so its pass signals are
  // reached by name inside the generate rather than through the bind.
  generate
    if (BUILD_R != 0) begin : g_check
      wire pass_start = g_cor.u_cor.pass_start;
      wire read_buf = g_cor.u_cor.read_buf;
      wire [3:0] read_entry = {g_cor.u_cor.rd_slot, g_cor.u_cor.token};
      wire valid_s2 = g_cor.u_cor.valid_s2;
      wire buf_s2 = g_cor.u_cor.buf_s2;
      wire [3*TSUM_W-1:0] mult_s2 = g_cor.u_cor.buf_s2 ? g_cor.u_cor.mult1 : g_cor.u_cor.mult0;

      // SUMS WRITTEN, BY JOB OF THE SLOT
      // A write in the cycle its slot takes a new job belongs to the old one.
      reg [JOB_W-1:0] act_job[0:1];
      reg [15:0] written;
      reg [JOB_W-1:0] written_job[0:15];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_job[0] <= {JOB_W{1'b0}};
          act_job[1] <= {JOB_W{1'b0}};
          written    <= 16'd0;
        end else if (prs_seq_flush) begin
          act_job[0] <= {JOB_W{1'b0}};
          act_job[1] <= {JOB_W{1'b0}};
          written    <= 16'd0;
        end else begin
          if (prs_act_accept) begin
            act_job[prs_seq_act_slot] <= act_job[prs_seq_act_slot] + 1'b1;
            written[prs_seq_act_slot*8+:8] <= 8'd0;
          end
          if (tsum_write) begin
            written[tsum_index] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (tsum_write) begin
          written_job[tsum_index] <= act_job[tsum_index[3]];
        end
      end

      // TILES AND PASSES
      // Tiles are followed from their commands, and the passes of a tile
      // take its tokens in order.
      reg [JOB_W-1:0] cor_job[0:1];

      wire tc_take = prs_seq_tc_cor_valid && prs_cor_tc_ready;
      wire tc_slot = prs_seq_tc_cor[TC_SLOT];
      wire tc_first = prs_seq_tc_cor[TC_JOB_FIRST];
      wire tc_group = (prs_seq_tc_cor[TC_SMODE+:2] == SCALE_GROUP);
      wire [JOB_W-1:0] tc_job = cor_job[tc_slot] + {{(JOB_W - 1) {1'b0}}, tc_first};
      logic [JOB_W+5:0] tiles[$];  // job, per-group, batch, slot
      reg [2:0] pass_token;
      logic tile_known;
      logic [JOB_W+5:0] tile;

      always_comb begin
        tile_known = (tiles.size() != 0);
        tile = tile_known ? tiles[0] : '0;
      end

      wire tile_slot = tile[0];
      wire [3:0] tile_batch = tile[4:1];
      wire tile_group = tile[5];
      wire [JOB_W-1:0] tile_job = tile[JOB_W+5:6];
      wire [3:0] pass_entry = {tile_slot, pass_token};
      wire row_pass = pass_start && tile_known && !tile_group;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cor_job[0] <= {JOB_W{1'b0}};
          cor_job[1] <= {JOB_W{1'b0}};
          tiles.delete();
          pass_token <= 3'd0;
        end else if (prs_seq_flush) begin
          cor_job[0] <= {JOB_W{1'b0}};
          cor_job[1] <= {JOB_W{1'b0}};
          tiles.delete();
          pass_token <= 3'd0;
        end else begin
          if (pass_start && tile_known) begin
            if ({1'b0, pass_token} == tile_batch - 4'd1) begin
              void'(tiles.pop_front());
              pass_token <= 3'd0;
            end else begin
              pass_token <= pass_token + 3'd1;
            end
          end
          if (tc_take) begin
            cor_job[tc_slot] <= tc_job;
            tiles.push_back({tc_job, tc_group, prs_seq_tc_cor[TC_BATCH+:4], tc_slot});
          end
        end
      end

      // OPERANDS OF EACH SLICE BUFFER
      reg [1:0] sum_pass;  // the buffer's pass multiplies by its token sum
      reg [TSUM_W-1:0] expected[0:1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_pass <= 2'b00;
        end else if (prs_seq_flush) begin
          sum_pass <= 2'b00;
        end else if (pass_start) begin
          sum_pass[read_buf] <= row_pass;
        end
      end

      always @(posedge clk) begin
        if (pass_start) begin
          expected[read_buf] <= prs_act_tsum[pass_entry*TSUM_W+:TSUM_W];
        end
      end

      // LOADS
      a_tsum_tile_known :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pass_start |-> tile_known);

      a_tsum_entry :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          row_pass |-> (read_entry == pass_entry));

      a_tsum_written :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          row_pass |-> (written[read_entry] && (written_job[read_entry] == tile_job)));

      a_tsum_loaded :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          (valid_s2 && sum_pass[buf_s2]) |-> (mult_s2 == {3{expected[buf_s2]}}));
    end else begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */  // build D has no correction unit
      wire unused = |{clk, rst_n, prs_seq_flush, prs_act_accept, prs_seq_act_slot, tsum_write,
                      tsum_index, prs_act_tsum, prs_seq_tc_cor_valid, prs_cor_tc_ready,
                      prs_seq_tc_cor};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
/* verilator lint_on DECLFILENAME */

bind prs_top prs_cor_tsum_chk #(
    .BUILD_R     (BUILD_R),
    .TC_W        (PRS_TC_W),
    .TC_SLOT     (PRS_TC_SLOT),
    .TC_SMODE    (PRS_TC_SMODE),
    .TC_BATCH    (PRS_TC_BATCH),
    .TC_JOB_FIRST(PRS_TC_JOB_FIRST),
    .SCALE_GROUP (PRS_SCALE_GROUP)
) u_prs_cor_tsum_chk (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .prs_seq_flush       (prs_seq_flush),
    .prs_act_accept      (u_act.prs_act_accept),
    .prs_seq_act_slot    (prs_seq_act_slot),
    .tsum_write          (u_act.u_quant.tsum_write),
    .tsum_index          (u_act.u_quant.index_s12),
    .prs_act_tsum        (prs_act_tsum),
    .prs_seq_tc_cor_valid(prs_seq_tc_cor_valid),
    .prs_cor_tc_ready    (prs_cor_tc_ready),
    .prs_seq_tc_cor      (prs_seq_tc_cor)
);
