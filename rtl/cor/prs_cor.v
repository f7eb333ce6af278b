// Correction unit of build R: offset and residual terms of every lane row and pass.
module prs_cor #(
    parameter integer LANES = 96
) (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_tc_cor_valid,
    prs_cor_tc_ready,
    prs_seq_tc_cor,
    prs_dec_of_valid,
    prs_cor_of_ready,
    prs_dec_of_data,
    prs_dec_rs_valid,
    prs_cor_rs_ready,
    prs_dec_rs_data,
    prs_act_tsum,
    prs_tbl_qs_valid,
    prs_tbl_qs_chunk,
    prs_tbl_qs_data,
    prs_tbl_qs_last,
    prs_cor_cv_valid,
    prs_lut_cv_ready,
    prs_cor_cv_data,
    prs_seq_flush
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = PRS_ACC_W_R;
  localparam integer TSUM_W = 24;
  localparam integer GSUM_W = 16;
  localparam integer OUT_DEPTH = 12;  // covers the nine cycles from issue to output
  localparam integer OUT_CNT_W = 4;
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam integer RES_ENTRY_W = PRS_RES_INDEX_W + 8;  // index and E4M3 value
  localparam integer RES_ROW_W = PRS_RES_ENTRIES * RES_ENTRY_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;  // only the flags are read
  input wire prs_seq_tc_cor_valid;
  output wire prs_cor_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_cor;  // the tile shape and metadata beats
  /* verilator lint_on UNUSEDSIGNAL */
  input wire prs_dec_of_valid;
  output wire prs_cor_of_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_of_data;
  input wire prs_dec_rs_valid;
  output wire prs_cor_rs_ready;
  input wire [PRS_BEAT_W-1:0] prs_dec_rs_data;
  input wire [2*PRS_MAX_BATCH*TSUM_W-1:0] prs_act_tsum;
  input wire prs_tbl_qs_valid;
  input wire [3:0] prs_tbl_qs_chunk;
  input wire [PRS_QS_CHUNK_W-1:0] prs_tbl_qs_data;
  input wire prs_tbl_qs_last;
  output wire prs_cor_cv_valid;
  input wire prs_lut_cv_ready;
  output wire [3*ACC_W-1:0] prs_cor_cv_data;
  input wire prs_seq_flush;

  // LAYOUT CHECK
  // Entries leave in the same order at both array widths. The undefined
  // module stops elaboration for any other value.
  generate
    if ((LANES != PRS_SLICE_GROUPS) && (LANES * 4 != PRS_SLICE_GROUPS)) begin : g_lanes_check
      prs_cor_lanes_unsupported u_lanes_check ();
    end
  endgenerate

  // TILE RECORD FIELDS
  localparam integer F_SLOT = 0;
  localparam integer F_ROWS = 1;  // 9 bits
  localparam integer F_KW = 10;  // 9 bits
  localparam integer F_PACKED = 19;
  localparam integer F_LROWS = 20;  // 9 bits
  localparam integer F_GROUP = 29;
  localparam integer F_TENSOR = 30;
  localparam integer F_BATCH = 31;  // 4 bits
  localparam integer F_RB_LAST = 35;
  localparam integer F_JOB_FIRST = 36;
  localparam integer F_MO = 37;  // 4 bits
  localparam integer F_MR = 41;  // 6 bits
  localparam integer F_AFFINE = 47;
  localparam integer F_RESID = 48;
  localparam integer F_SCALES = 49;  // 2 bits, scale groups per row
  localparam integer REC_W = 51;

  // JOB RECORDS
  wire [PRS_JI_W-1:0] job_info[0:1];

  assign job_info[0] = prs_seq_job_info[PRS_JI_W-1:0];
  assign job_info[1] = prs_seq_job_info[2*PRS_JI_W-1:PRS_JI_W];

  // Readies stay low until the first cycle after reset.
  reg alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // TILE COMMANDS
  // A tile takes one of two halves from its command until its last pass has
  // read the store, so the decoder can run one tile ahead.
  reg [1:0] half_valid;
  reg [1:0] half_meta;  // offsets and residuals written
  reg [REC_W-1:0] half_rec0;
  reg [REC_W-1:0] half_rec1;
  reg take_half;
  reg write_half;
  reg read_half;

  wire tc_slot = prs_seq_tc_cor[PRS_TC_SLOT];
  wire [3:0] tc_flags = job_info[tc_slot][PRS_JI_FLAGS+:4];
  wire [8:0] tc_kw = prs_seq_tc_cor[PRS_TC_KW+:9];
  wire [1:0] tc_smode = prs_seq_tc_cor[PRS_TC_SMODE+:2];
  wire [1:0] tc_scales = (tc_kw > 9'd256) ? 2'd3 : (tc_kw > 9'd128) ? 2'd2 : 2'd1;

  wire [REC_W-1:0] tc_rec = {
    tc_scales,
    tc_flags[PRS_FLAG_RESIDUALS],
    tc_flags[PRS_FLAG_AFFINE],
    prs_seq_tc_cor[PRS_TC_MR_BEATS+:6],
    prs_seq_tc_cor[PRS_TC_MO_BEATS+:4],
    prs_seq_tc_cor[PRS_TC_JOB_FIRST],
    prs_seq_tc_cor[PRS_TC_RB_LAST],
    prs_seq_tc_cor[PRS_TC_BATCH+:4],
    tc_smode == PRS_SCALE_TENSOR,
    tc_smode == PRS_SCALE_GROUP,
    prs_seq_tc_cor[PRS_TC_LROWS+:9],
    prs_seq_tc_cor[PRS_TC_PACKED],
    tc_kw,
    prs_seq_tc_cor[PRS_TC_ROWS+:9],
    tc_slot
  };

  assign prs_cor_tc_ready = alive && !half_valid[take_half];

  wire tc_take = prs_seq_tc_cor_valid && prs_cor_tc_ready;

  // METADATA WRITER
  wire [REC_W-1:0] wr_rec = write_half ? half_rec1 : half_rec0;
  wire wr_active = half_valid[write_half] && !half_meta[write_half];

  reg [3:0] of_count;
  reg [5:0] rs_count;
  reg [7:0] tensor_ofs[0:1];  // offset of a per-tensor job, by slot

  wire of_want = wr_active && (of_count != wr_rec[F_MO+:4]);
  wire rs_want = wr_active && (rs_count != wr_rec[F_MR+:6]);
  wire meta_done = wr_active && !of_want && !rs_want;

  wire store_of_ready;
  wire store_rs_ready;

  assign prs_cor_of_ready = of_want && store_of_ready;
  assign prs_cor_rs_ready = rs_want && store_rs_ready;

  wire of_take = prs_dec_of_valid && prs_cor_of_ready;
  wire rs_take = prs_dec_rs_valid && prs_cor_rs_ready;

  always @(posedge clk) begin
    if (of_take && (of_count == 4'd0) && wr_rec[F_JOB_FIRST] && wr_rec[F_TENSOR]) begin
      tensor_ofs[wr_rec[F_SLOT]] <= prs_dec_of_data[7:0];
    end
  end

  // PASS CONTROL
  reg run;
  reg read_buf;  // slice buffer of the pass
  reg [2:0] token;
  reg [7:0] lrow;  // lane row
  reg [1:0] sub;  // row within a packed lane row
  reg [8:0] row;  // row of the residual read
  reg [5:0] res_beat;
  reg [2:0] res_slot;
  reg [9:0] ofs_base;
  reg [OUT_CNT_W-1:0] reserved;  // output entries claimed by lane rows in flight

  wire [1:0] slice_full;
  wire [3*GSUM_W-1:0] group_sums;

  wire [REC_W-1:0] rd_rec = read_half ? half_rec1 : half_rec0;
  wire rd_slot = rd_rec[F_SLOT];
  wire [8:0] rd_rows = rd_rec[F_ROWS+:9];
  wire [8:0] rd_kw = rd_rec[F_KW+:9];
  wire rd_packed = rd_rec[F_PACKED];
  wire [8:0] rd_lrows = rd_rec[F_LROWS+:9];
  wire rd_group = rd_rec[F_GROUP];
  wire rd_tensor = rd_rec[F_TENSOR];
  wire [3:0] rd_batch = rd_rec[F_BATCH+:4];
  wire rd_rb_last = rd_rec[F_RB_LAST];
  wire rd_affine = rd_rec[F_AFFINE];
  wire rd_resid = rd_rec[F_RESID];
  wire [1:0] rd_scales = rd_rec[F_SCALES+:2];

  wire tile_ready = half_valid[read_half] && half_meta[read_half];
  wire pass_start = !run && tile_ready && slice_full[read_buf];

  // A packed tile with residuals takes one row per cycle, so a lane row
  // takes up to three ops. Every other lane row is one op.
  wire split = rd_packed && rd_resid;
  wire [8:0] row_next = row + 9'd1;
  wire op_first = !split || (sub == 2'd0);
  wire op_last = !split || (sub == 2'd2) || (row_next == rd_rows);
  wire lrow_last = ({1'b0, lrow} == rd_lrows - 9'd1);
  wire pass_last = op_last && lrow_last;
  wire tile_last = pass_last && ({1'b0, token} == rd_batch - 4'd1);
  wire credit_ok = (reserved != OUT_FULL);
  // A read issued in the flush cycle is dropped with the rest of the pipeline,
  // so issue does not wait for the flush input, which keeps it off the ready path.
  wire issue = run && (!op_first || credit_ok);

  // OP FIELDS
  wire [9:0] rows_wide = {1'b0, rd_rows};
  wire [2:0] row_mask = {ofs_base + 10'd2 < rows_wide, ofs_base + 10'd1 < rows_wide, 1'b1};
  wire [2:0] tile_ofs_en = !rd_affine ? 3'b000 :
                           rd_packed ? ((rd_group || rd_rb_last) ? 3'b111 : 3'b000) :
                           rd_group ? {rd_scales == 2'd3, rd_scales != 2'd1, 1'b1} :
                           (rd_rb_last ? 3'b001 : 3'b000);
  wire [2:0] op_ofs_en = tile_ofs_en & (rd_packed ? row_mask : 3'b111);
  wire op_ofs_ram = rd_affine && !rd_tensor && (rd_group || rd_rb_last);
  wire [2:0] op_mask = split ? (3'b001 << sub) : 3'b111;
  wire [9:0] ofs_step = rd_packed ? 10'd3 : rd_group ? {8'd0, rd_scales} : 10'd1;
  wire row_step = !rd_packed || split;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run       <= 1'b0;
      read_buf  <= 1'b0;
      read_half <= 1'b0;
      token     <= 3'd0;
      lrow      <= 8'd0;
      sub       <= 2'd0;
      row       <= 9'd0;
      res_beat  <= 6'd0;
      res_slot  <= 3'd0;
      ofs_base  <= 10'd0;
    end else if (prs_seq_flush) begin
      run       <= 1'b0;
      read_buf  <= 1'b0;
      read_half <= 1'b0;
      token     <= 3'd0;
      lrow      <= 8'd0;
      sub       <= 2'd0;
      row       <= 9'd0;
      res_beat  <= 6'd0;
      res_slot  <= 3'd0;
      ofs_base  <= 10'd0;
    end else if (pass_start) begin
      run      <= 1'b1;
      lrow     <= 8'd0;
      sub      <= 2'd0;
      row      <= 9'd0;
      res_beat <= 6'd0;
      res_slot <= 3'd0;
      ofs_base <= 10'd0;
    end else if (issue) begin
      if (row_step) begin
        row <= row_next;
        if (res_slot == 3'd6) begin
          res_slot <= 3'd0;
          res_beat <= res_beat + 6'd1;
        end else begin
          res_slot <= res_slot + 3'd1;
        end
      end
      if (op_last) begin
        sub      <= 2'd0;
        lrow     <= lrow + 8'd1;
        ofs_base <= ofs_base + ofs_step;
      end else begin
        sub <= sub + 2'd1;
      end
      if (pass_last) begin
        run      <= 1'b0;
        read_buf <= !read_buf;
        if (tile_last) begin
          read_half <= !read_half;
          token     <= 3'd0;
        end else begin
          token <= token + 3'd1;
        end
      end
    end
  end

  // PASS OPERANDS
  // Each slice buffer has its own operands, so a pass can start while the
  // previous one is still in the pipeline.
  reg [3*TSUM_W-1:0] mult0;
  reg [3*TSUM_W-1:0] mult1;

  wire [TSUM_W-1:0] token_sum = prs_act_tsum[{rd_slot, token}*TSUM_W+:TSUM_W];
  wire [TSUM_W-1:0] group_wide[0:2];
  wire [3*TSUM_W-1:0] pass_mult;

  genvar j;
  generate
    for (j = 0; j < 3; j = j + 1) begin : g_mult
      wire [GSUM_W-1:0] gsum = rd_packed ? group_sums[0+:GSUM_W] : group_sums[j*GSUM_W+:GSUM_W];
      assign group_wide[j] = {{(TSUM_W - GSUM_W) {gsum[GSUM_W-1]}}, gsum};
      assign pass_mult[j*TSUM_W+:TSUM_W] = rd_group ? group_wide[j] : token_sum;
    end
  endgenerate

  always @(posedge clk) begin
    if (pass_start && !read_buf) begin
      mult0 <= pass_mult;
    end
    if (pass_start && read_buf) begin
      mult1 <= pass_mult;
    end
  end

  // STAGE S1, STORE READ
  reg valid_s1;
  reg first_s1;
  reg last_s1;
  reg pass_last_s1;
  reg tile_last_s1;
  reg half_s1;
  reg [2:0] mask_s1;
  reg buf_s1;
  reg slot_s1;
  reg [8:0] kw_s1;
  reg res_en_s1;
  reg by_index_s1;
  reg [1:0] third_s1;
  reg [2:0] ofs_en_s1;
  reg tensor_s1;

  wire [RES_ROW_W-1:0] row_s1;
  wire [23:0] offsets_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      pass_last_s1 <= 1'b0;
      tile_last_s1 <= 1'b0;
      half_s1      <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_s1     <= 1'b0;
      pass_last_s1 <= 1'b0;
      tile_last_s1 <= 1'b0;
    end else begin
      valid_s1     <= issue;
      pass_last_s1 <= issue && pass_last;
      tile_last_s1 <= issue && tile_last;
      half_s1      <= read_half;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      first_s1    <= op_first;
      last_s1     <= op_last;
      mask_s1     <= op_mask;
      buf_s1      <= read_buf;
      slot_s1     <= rd_slot;
      kw_s1       <= rd_kw;
      res_en_s1   <= rd_resid;
      by_index_s1 <= !rd_packed && rd_group;
      third_s1    <= rd_packed ? sub : 2'd0;
      ofs_en_s1   <= op_ofs_en;
      tensor_s1   <= rd_tensor;
    end
  end

  prs_cor_meta u_meta (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (prs_seq_flush),
      .of_valid     (prs_dec_of_valid && of_want),
      .of_ready     (store_of_ready),
      .of_half      (write_half),
      .of_beat      (of_count),
      .of_data      (prs_dec_of_data),
      .rs_valid     (prs_dec_rs_valid && rs_want),
      .rs_ready     (store_rs_ready),
      .rs_half      (write_half),
      .rs_beat      (rs_count),
      .rs_data      (prs_dec_rs_data),
      .rd_valid     (issue),
      .rd_half      (read_half),
      .rd_res       (rd_resid),
      .rd_beat      (res_beat),
      .rd_slot      (res_slot),
      .rd_ofs       (op_ofs_ram),
      .rd_base      (ofs_base),
      .rd_row_s1    (row_s1),
      .rd_offsets_s1(offsets_s1)
  );

  // STAGE S2, SLICE VALUES
  reg valid_s2;
  reg first_s2;
  reg last_s2;
  reg pass_last_s2;
  reg [2:0] mask_s2;
  reg buf_s2;
  reg [8:0] kw_s2;
  reg res_en_s2;
  reg by_index_s2;
  reg [1:0] third_s2;
  reg [RES_ROW_W-1:0] row_s2;
  reg [23:0] ofs_s2;

  wire [23:0] ofs_s1;

  generate
    for (j = 0; j < 3; j = j + 1) begin : g_ofs
      wire [7:0] ofs = tensor_s1 ? tensor_ofs[slot_s1] : offsets_s1[j*8+:8];
      assign ofs_s1[j*8+:8] = ofs_en_s1[j] ? ofs : 8'd0;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      pass_last_s2 <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_s2     <= 1'b0;
      pass_last_s2 <= 1'b0;
    end else begin
      valid_s2     <= valid_s1;
      pass_last_s2 <= pass_last_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      first_s2    <= first_s1;
      last_s2     <= last_s1;
      mask_s2     <= mask_s1;
      buf_s2      <= buf_s1;
      kw_s2       <= kw_s1;
      res_en_s2   <= res_en_s1;
      by_index_s2 <= by_index_s1;
      third_s2    <= third_s1;
      row_s2      <= row_s1;
      ofs_s2      <= ofs_s1;
    end
  end

  wire [PRS_RES_ENTRIES*PRS_RES_INDEX_W-1:0] index_s2;
  wire [PRS_RES_ENTRIES*8-1:0] q_s2;

  generate
    for (j = 0; j < PRS_RES_ENTRIES; j = j + 1) begin : g_index
      assign index_s2[j*PRS_RES_INDEX_W+:PRS_RES_INDEX_W] = row_s2[j*RES_ENTRY_W+:PRS_RES_INDEX_W];
    end
  endgenerate

  prs_cor_slice u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (prs_seq_flush),
      .qs_valid     (prs_tbl_qs_valid),
      .qs_chunk     (prs_tbl_qs_chunk),
      .qs_data      (prs_tbl_qs_data),
      .qs_last      (prs_tbl_qs_last),
      .full         (slice_full),
      .release_valid(valid_s2 && pass_last_s2),
      .release_buf  (buf_s2),
      .sum_buf      (read_buf),
      .group_sums   (group_sums),
      .rd_buf       (buf_s2),
      .rd_index     (index_s2),
      .rd_values    (q_s2)
  );

  // STAGES S3 TO S6, TERMS AND SUMS
  reg [6:3] valid_q;
  reg [6:3] first_q;
  reg [6:3] last_q;
  reg [2:0] mask_q  [3:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 4'd0;
    end else if (prs_seq_flush) begin
      valid_q <= 4'd0;
    end else begin
      valid_q <= {valid_q[5:3], valid_s2};
    end
  end

  always @(posedge clk) begin
    first_q[3] <= first_s2;
    last_q[3] <= last_s2;
    mask_q[3] <= mask_s2;
    first_q[6:4] <= first_q[5:3];
    last_q[6:4] <= last_q[5:3];
    mask_q[4] <= mask_q[3];
    mask_q[5] <= mask_q[4];
    mask_q[6] <= mask_q[5];
  end

  wire [3*ACC_W-1:0] sum_s6;

  prs_cor_math #(
      .ACC_W(ACC_W)
  ) u_math (
      .clk        (clk),
      .valid_s2   (valid_s2),
      .row_s2     (row_s2),
      .q_s2       (q_s2),
      .res_en_s2  (res_en_s2),
      .kw_s2      (kw_s2),
      .by_index_s2(by_index_s2),
      .third_s2   (third_s2),
      .ofs_s2     (ofs_s2),
      .mult_s2    (buf_s2 ? mult1 : mult0),
      .valid_s3   (valid_q[3]),
      .valid_s4   (valid_q[4]),
      .valid_s5   (valid_q[5]),
      .sum_s6     (sum_s6)
  );

  // STAGE S7, LANE ROW ENTRY
  // A split lane row writes one third per op, and its first op clears the
  // thirds without a row.
  reg [3*ACC_W-1:0] entry_s7;
  reg push_s7;

  integer third;

  always @(posedge clk) begin
    for (third = 0; third < 3; third = third + 1) begin
      if (valid_q[6] && mask_q[6][third]) begin
        entry_s7[third*ACC_W+:ACC_W] <= sum_s6[third*ACC_W+:ACC_W];
      end else if (valid_q[6] && first_q[6]) begin
        entry_s7[third*ACC_W+:ACC_W] <= {ACC_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s7 <= 1'b0;
    end else if (prs_seq_flush) begin
      push_s7 <= 1'b0;
    end else begin
      push_s7 <= valid_q[6] && last_q[6];
    end
  end

  // OUTPUT
  // Lane rows claim their entry at issue, so the queue always has room for a
  // push and its ready and count have no reader here.
  wire cv_pop = prs_cor_cv_valid && prs_lut_cv_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  prs_fifo #(
      .WIDTH(3 * ACC_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .in_valid (push_s7),
      .in_ready (),
      .in_data  (entry_s7),
      .out_valid(prs_cor_cv_valid),
      .out_ready(prs_lut_cv_ready),
      .out_data (prs_cor_cv_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TILE HALVES AND CLAIMS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid <= 2'b00;
      half_meta  <= 2'b00;
      half_rec0  <= {REC_W{1'b0}};
      half_rec1  <= {REC_W{1'b0}};
      take_half  <= 1'b0;
      write_half <= 1'b0;
      of_count   <= 4'd0;
      rs_count   <= 6'd0;
      reserved   <= {OUT_CNT_W{1'b0}};
    end else if (prs_seq_flush) begin
      half_valid <= 2'b00;
      half_meta  <= 2'b00;
      take_half  <= 1'b0;
      write_half <= 1'b0;
      of_count   <= 4'd0;
      rs_count   <= 6'd0;
      reserved   <= {OUT_CNT_W{1'b0}};
    end else begin
      if (tc_take) begin
        take_half <= !take_half;
        half_valid[take_half] <= 1'b1;
        if (take_half) begin
          half_rec1 <= tc_rec;
        end else begin
          half_rec0 <= tc_rec;
        end
      end

      if (of_take) begin
        of_count <= of_count + 4'd1;
      end
      if (rs_take) begin
        rs_count <= rs_count + 6'd1;
      end
      if (meta_done) begin
        half_meta[write_half] <= 1'b1;
        write_half <= !write_half;
        of_count <= 4'd0;
        rs_count <= 6'd0;
      end

      // The half is free once the last op of its last pass has its store data.
      if (tile_last_s1) begin
        half_valid[half_s1] <= 1'b0;
        half_meta[half_s1]  <= 1'b0;
      end

      reserved <= reserved + {{(OUT_CNT_W - 1) {1'b0}}, issue && op_first}
                           - {{(OUT_CNT_W - 1) {1'b0}}, cv_pop};
    end
  end

endmodule
