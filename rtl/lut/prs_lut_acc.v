// Span accumulate: slice sums, row accumulators and span bundles.
module prs_lut_acc #(
    parameter integer ACC_W      = 32,
    parameter integer SUM_W      = 32,  // accumulator bits the sums need
    parameter integer QUARTERS   = 1,   // passes per tile and token
    parameter integer FRAC_W     = 0,   // fraction bits of the accumulators
    parameter integer THIRD_W    = 15,
    parameter integer ROW_W      = 8,
    parameter integer ACC_ADDR_W = 8,
    parameter integer CORRECT    = 0    // build R: add correction entries
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  prs_seq_flush,
    // control at s5
    input  wire                  prs_lut_valid_s5,
    input  wire                  prs_lut_emit_s5,
    input  wire                  prs_lut_end_s5,
    input  wire [           2:0] prs_lut_mask_s5,
    input  wire                  prs_lut_group_s5,
    input  wire                  prs_lut_packed_s5,
    input  wire                  prs_lut_start_s5,
    input  wire [           1:0] prs_lut_quarter_s5,
    input  wire [           2:0] prs_lut_token_s5,
    input  wire [           7:0] prs_lut_rb_s5,
    input  wire [     ROW_W-1:0] prs_lut_r0_s5,
    input  wire [           2:0] prs_lut_lane0_s5,
    input  wire [           1:0] prs_lut_nrows_s5,
    input  wire                  prs_lut_new_a_s5,
    input  wire                  prs_lut_straddle_s5,
    input  wire                  prs_lut_write_a_s5,
    input  wire                  prs_lut_write_b_s5,
    input  wire                  prs_lut_read_s5,
    input  wire [ACC_ADDR_W-1:0] prs_lut_addr_a_s5,
    input  wire [ACC_ADDR_W-1:0] prs_lut_addr_b_s5,
    // segment sums at s6, one per lane third of the lanes in use
    input  wire [ 3*THIRD_W-1:0] prs_lut_third_s6,
    // correction entries of the lane row at s5 (build R)
    input  wire [   3*SUM_W-1:0] prs_lut_cv_s5,
    // spans
    output reg                   prs_lut_sp_valid,
    output reg  [           2:0] prs_lut_sp_mask,
    output reg  [   3*ACC_W-1:0] prs_lut_sp_value,
    output reg  [          23:0] prs_lut_sp_row,
    output reg  [           2:0] prs_lut_sp_token,
    output reg                   prs_lut_sp_end
);

  localparam integer ROWS_PER_WORD = 8;
  localparam integer WORD_W = ROWS_PER_WORD * SUM_W;
  localparam integer SLICE_W = THIRD_W + 2;  // three thirds of one row
  localparam integer PART_W = (CORRECT != 0) ? ACC_W : SLICE_W;  // fixed point in build R
  localparam [0:0] QUARTERED = (QUARTERS > 1);
  localparam integer RAM_COLUMN_W = 256;  // macro width
  localparam integer RAM_W = ((WORD_W + RAM_COLUMN_W - 1) / RAM_COLUMN_W) * RAM_COLUMN_W;

  // S6 CONTROL
  reg                  valid_s6;
  reg                  emit_s6;
  reg                  end_s6;
  reg [           2:0] mask_s6;
  reg                  group_s6;
  reg                  packed_s6;
  reg                  start_s6;
  reg [           1:0] quarter_s6;
  reg [           2:0] token_s6;
  reg [           7:0] rb_s6;
  reg [     ROW_W-1:0] r0_s6;
  reg [           2:0] lane0_s6;
  reg [           1:0] nrows_s6;
  reg                  new_a_s6;
  reg                  straddle_s6;
  reg                  write_a_s6;
  reg                  write_b_s6;
  reg                  read_s6;
  reg [ACC_ADDR_W-1:0] addr_a_s6;
  reg [ACC_ADDR_W-1:0] addr_b_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= prs_lut_valid_s5;
    end
  end

  always @(posedge clk) begin
    emit_s6     <= prs_lut_emit_s5;
    end_s6      <= prs_lut_end_s5;
    mask_s6     <= prs_lut_mask_s5;
    group_s6    <= prs_lut_group_s5;
    packed_s6   <= prs_lut_packed_s5;
    start_s6    <= prs_lut_start_s5;
    quarter_s6  <= prs_lut_quarter_s5;
    token_s6    <= prs_lut_token_s5;
    rb_s6       <= prs_lut_rb_s5;
    r0_s6       <= prs_lut_r0_s5;
    lane0_s6    <= prs_lut_lane0_s5;
    nrows_s6    <= prs_lut_nrows_s5;
    new_a_s6    <= prs_lut_new_a_s5;
    straddle_s6 <= prs_lut_straddle_s5;
    write_a_s6  <= prs_lut_write_a_s5;
    write_b_s6  <= prs_lut_write_b_s5;
    read_s6     <= prs_lut_valid_s5 && prs_lut_read_s5;
    addr_a_s6   <= prs_lut_addr_a_s5;
    addr_b_s6   <= prs_lut_addr_b_s5;
  end

  // ACCUMULATOR RAM
  // Reads and writes never meet, because entry reserves the port for both.
  reg write_a_valid_s9;
  reg [ACC_ADDR_W-1:0] write_a_addr_s9;
  reg [WORD_W-1:0] write_a_data_s9;
  reg write_b_valid_s9;
  reg [ACC_ADDR_W-1:0] write_b_addr_s9;
  reg [WORD_W-1:0] write_b_data_s9;
  reg write_b_valid_s10;
  reg [ACC_ADDR_W-1:0] write_b_addr_s10;
  reg [WORD_W-1:0] write_b_data_s10;

  wire read_now = prs_lut_valid_s5 && prs_lut_read_s5;
  wire [ACC_ADDR_W-1:0] read_addr = prs_lut_new_a_s5 ? prs_lut_addr_a_s5 : prs_lut_addr_b_s5;
  wire ram_we = write_a_valid_s9 || write_b_valid_s10;
  wire [ACC_ADDR_W-1:0] ram_addr = write_a_valid_s9 ? write_a_addr_s9
                                 : write_b_valid_s10 ? write_b_addr_s10
                                 : read_addr;
  wire [WORD_W-1:0] ram_wdata = write_a_valid_s9 ? write_a_data_s9 : write_b_data_s10;
  wire [WORD_W-1:0] ram_rdata;

  // A build R word of 280 bits is padded to whole macro columns, because
  // prs_ram_sp maps to the macro only when its width is a multiple of 256.
  generate
    if (RAM_W == WORD_W) begin : g_ram
      prs_ram_sp #(
          .DEPTH (256),
          .WIDTH (WORD_W),
          .ADDR_W(ACC_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_we || read_now),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );
    end else begin : g_ram_padded
      /* verilator lint_off UNUSEDSIGNAL */  // padding columns
      wire [RAM_W-1:0] rdata_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      prs_ram_sp #(
          .DEPTH (256),
          .WIDTH (RAM_W),
          .ADDR_W(ACC_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_we || read_now),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata({{(RAM_W - WORD_W) {1'b0}}, ram_wdata}),
          .rdata(rdata_padded)
      );

      assign ram_rdata = rdata_padded[WORD_W-1:0];
    end
  endgenerate

  // LANE THIRDS
  // With quarters, lanes 24q to 24q + 23 are in use, in three segments of
  // eight. Segment s is lanes 8(3q + s) upward and belongs to lane third
  // (3q + s) / 4. Without quarters segment s is lane third s.
  wire [3*SLICE_W-1:0] segment;
  wire [          5:0] segment_third;

  genvar seg;
  generate
    for (seg = 0; seg < 3; seg = seg + 1) begin : g_segment
      wire [THIRD_W-1:0] sum = prs_lut_third_s6[seg*THIRD_W+:THIRD_W];
      assign segment[seg*SLICE_W+:SLICE_W] = {{2{sum[THIRD_W-1]}}, sum};
      if (QUARTERED) begin : g_quarter
        localparam [3:0] SEG = seg;
        /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the segment within its third
        wire [3:0] octet = {1'b0, quarter_s6, 1'b0} + {2'b00, quarter_s6} + SEG;
        /* verilator lint_on UNUSEDSIGNAL */
        assign segment_third[seg*2+:2] = octet[3:2];
      end else begin : g_whole
        localparam [1:0] SEG = seg;
        assign segment_third[seg*2+:2] = SEG;
        /* verilator lint_off UNUSEDSIGNAL */  // one pass uses every lane
        wire unused_quarter = |quarter_s6;
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  wire [  PART_W-1:0] row_part;
  wire [3*PART_W-1:0] third_part;
  wire [ 3*SUM_W-1:0] correction_s6;

  // CORRECTIONS
  // In build R each third adds its entry of the lane row, and the row sum of
  // an unpacked tile adds all three. The entries' sum is formed a stage early
  // so that each part is one carry-save add of four operands. Parts are
  // formed in SUM_W bits and carried sign-extended to ACC_W.
  genvar third;
  generate
    if (CORRECT != 0) begin : g_correct
      reg  [3*SUM_W-1:0] cv_s6;
      reg  [  SUM_W-1:0] cv_row_s6;
      wire [  SUM_W-1:0] row_fixed;

      always @(posedge clk) begin
        cv_s6 <= prs_lut_cv_s5;
        cv_row_s6 <= prs_lut_cv_s5[0*SUM_W+:SUM_W] + prs_lut_cv_s5[1*SUM_W+:SUM_W]
            + prs_lut_cv_s5[2*SUM_W+:SUM_W];
      end

      assign correction_s6 = cv_s6;

      prs_lut_fix_add #(
          .TERM_W(SLICE_W),
          .ACC_W (SUM_W),
          .FRAC_W(FRAC_W)
      ) u_row_add (
          .term_0    (segment[0*SLICE_W+:SLICE_W]),
          .term_1    (segment[1*SLICE_W+:SLICE_W]),
          .term_2    (segment[2*SLICE_W+:SLICE_W]),
          .correction(cv_row_s6),
          .sum       (row_fixed)
      );

      assign row_part = {{(PART_W - SUM_W) {row_fixed[SUM_W-1]}}, row_fixed};
    end else begin : g_plain
      wire [SLICE_W-1:0] row_sum = segment[0*SLICE_W+:SLICE_W] + segment[1*SLICE_W+:SLICE_W]
          + segment[2*SLICE_W+:SLICE_W];

      assign row_part      = row_sum;
      assign correction_s6 = {(3 * SUM_W) {1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */  // build D has no corrections
      wire unused_cv = |{prs_lut_cv_s5, correction_s6};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  generate
    for (third = 0; third < 3; third = third + 1) begin : g_third
      localparam [1:0] THIRD = third;
      wire [SLICE_W-1:0] term_0 = (segment_third[1:0] == THIRD) ? segment[0*SLICE_W+:SLICE_W]
                                                               : {SLICE_W{1'b0}};
      wire [SLICE_W-1:0] term_1 = (segment_third[3:2] == THIRD) ? segment[1*SLICE_W+:SLICE_W]
                                                               : {SLICE_W{1'b0}};
      wire [SLICE_W-1:0] term_2 = (segment_third[5:4] == THIRD) ? segment[2*SLICE_W+:SLICE_W]
                                                               : {SLICE_W{1'b0}};
      if (CORRECT != 0) begin : g_correct
        wire [SUM_W-1:0] fixed;

        prs_lut_fix_add #(
            .TERM_W(SLICE_W),
            .ACC_W (SUM_W),
            .FRAC_W(FRAC_W)
        ) u_add (
            .term_0    (term_0),
            .term_1    (term_1),
            .term_2    (term_2),
            .correction(correction_s6[third*SUM_W+:SUM_W]),
            .sum       (fixed)
        );

        assign third_part[third*PART_W+:PART_W] = {{(PART_W - SUM_W) {fixed[SUM_W-1]}}, fixed};
      end else begin : g_plain
        assign third_part[third*SLICE_W+:SLICE_W] = term_0 + term_1 + term_2;
      end
    end
  endgenerate

  reg [PART_W-1:0] part_s7[0:2];
  reg [WORD_W-1:0] read_word_s7;

  // S7 CONTROL
  reg valid_s7;
  reg emit_s7;
  reg end_s7;
  reg [2:0] mask_s7;
  reg group_s7;
  reg start_s7;
  reg [2:0] token_s7;
  reg [7:0] rb_s7;
  reg [ROW_W-1:0] r0_s7;
  reg [2:0] lane0_s7;
  reg [1:0] nrows_s7;
  reg new_a_s7;
  reg straddle_s7;
  reg write_a_s7;
  reg write_b_s7;
  reg [ACC_ADDR_W-1:0] addr_a_s7;
  reg [ACC_ADDR_W-1:0] addr_b_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always @(posedge clk) begin
    part_s7[0] <= (packed_s6 || group_s6) ? third_part[0*PART_W+:PART_W] : row_part;
    part_s7[1] <= third_part[1*PART_W+:PART_W];
    part_s7[2] <= third_part[2*PART_W+:PART_W];
    if (read_s6) begin
      read_word_s7 <= ram_rdata;
    end
    emit_s7     <= emit_s6;
    end_s7      <= end_s6;
    mask_s7     <= mask_s6;
    group_s7    <= group_s6;
    start_s7    <= start_s6;
    token_s7    <= token_s6;
    rb_s7       <= rb_s6;
    r0_s7       <= r0_s6;
    lane0_s7    <= lane0_s6;
    nrows_s7    <= nrows_s6;
    new_a_s7    <= new_a_s6;
    straddle_s7 <= straddle_s6;
    write_a_s7  <= write_a_s6;
    write_b_s7  <= write_b_s6;
    addr_a_s7   <= addr_a_s6;
    addr_b_s7   <= addr_b_s6;
  end

  // ROW ACCUMULATE
  // The window holds the lane row's first word and the next one. A word the
  // lane row did not start is still in the current-word register. Group
  // spans pass straight through unless quarters carry them.
  reg  [  WORD_W-1:0] current_word;
  wire                direct_s7 = group_s7 && !QUARTERED;
  wire [  WORD_W-1:0] fresh_word = start_s7 ? {WORD_W{1'b0}} : read_word_s7;
  wire [  WORD_W-1:0] base_a = new_a_s7 ? fresh_word : current_word;
  wire [2*WORD_W-1:0] window = {fresh_word, base_a};
  wire [         2:0] live = {nrows_s7 == 2'd3, nrows_s7 != 2'd1, 1'b1};

  // ROW SUMS
  // Only window rows lane0 to lane0 + 2 can take a part, so each of the
  // three positions picks its row, adds its part and puts the sum back. A
  // direct group span adds its parts to zero.
  wire [ 3*SUM_W-1:0] row_sum;

  genvar position;
  generate
    for (position = 0; position < 3; position = position + 1) begin : g_sum
      reg     [SUM_W-1:0] picked;
      integer             first;

      always @(*) begin
        picked = {SUM_W{1'b0}};
        for (first = 0; first < ROWS_PER_WORD; first = first + 1) begin
          picked = picked | (window[(first+position)*SUM_W+:SUM_W]
              & {SUM_W{!direct_s7 && (lane0_s7 == first[2:0])}});
        end
      end

      wire [PART_W-1:0] part = part_s7[position];
      wire [ SUM_W-1:0] addend;
      if (CORRECT != 0) begin : g_fixed
        assign addend = part[SUM_W-1:0];
        /* verilator lint_off UNUSEDSIGNAL */  // sign copies above SUM_W
        wire unused_part = |part[PART_W-1:SUM_W];
        /* verilator lint_on UNUSEDSIGNAL */
      end else begin : g_integer
        wire [ACC_W-1:0] widened = {
          {(ACC_W - SLICE_W - FRAC_W) {part[SLICE_W-1]}}, part, {FRAC_W{1'b0}}
        };
        assign addend = widened[SUM_W-1:0];
      end
      wire [SUM_W-1:0] term = addend & {SUM_W{live[position] || direct_s7}};
      assign row_sum[position*SUM_W+:SUM_W] = picked + term;
    end
  endgenerate

  wire [2*WORD_W-1:0] window_sum;

  genvar lane;
  generate
    for (lane = 0; lane < 2 * ROWS_PER_WORD; lane = lane + 1) begin : g_lane
      if (lane < ROWS_PER_WORD + 2) begin : g_taken
        wire [3:0] offset = lane[3:0] - {1'b0, lane0_s7};
        assign window_sum[lane*SUM_W+:SUM_W] = (offset == 4'd0) ? row_sum[0*SUM_W+:SUM_W]
                                             : (offset == 4'd1) ? row_sum[1*SUM_W+:SUM_W]
                                             : (offset == 4'd2) ? row_sum[2*SUM_W+:SUM_W]
                                             : window[lane*SUM_W+:SUM_W];
      end else begin : g_kept
        assign window_sum[lane*SUM_W+:SUM_W] = window[lane*SUM_W+:SUM_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_s7 && !direct_s7) begin
      current_word <= straddle_s7 ? window_sum[WORD_W+:WORD_W] : window_sum[0+:WORD_W];
    end
  end

  // S8
  // A straddling lane row's second word is the current word in this stage.
  reg                  valid_s8;
  reg                  emit_s8;
  reg                  end_s8;
  reg [           2:0] mask_s8;
  reg [           2:0] token_s8;
  reg [           7:0] rb_s8;
  reg [     ROW_W-1:0] r0_s8;
  reg                  write_a_s8;
  reg                  write_b_s8;
  reg [ACC_ADDR_W-1:0] addr_a_s8;
  reg [ACC_ADDR_W-1:0] addr_b_s8;
  reg [    WORD_W-1:0] word_a_s8;
  reg [   3*SUM_W-1:0] sum_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else if (prs_seq_flush) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always @(posedge clk) begin
    emit_s8    <= emit_s7;
    end_s8     <= end_s7;
    mask_s8    <= mask_s7;
    token_s8   <= token_s7;
    rb_s8      <= rb_s7;
    r0_s8      <= r0_s7;
    write_a_s8 <= write_a_s7;
    write_b_s8 <= write_b_s7;
    addr_a_s8  <= addr_a_s7;
    addr_b_s8  <= addr_b_s7;
    word_a_s8  <= window_sum[0+:WORD_W];
    sum_s8     <= row_sum;
  end

  // SPAN VALUES
  wire [3*ACC_W-1:0] span_value;

  generate
    for (position = 0; position < 3; position = position + 1) begin : g_position
      wire [SUM_W-1:0] sum = sum_s8[position*SUM_W+:SUM_W];
      assign span_value[position*ACC_W+:ACC_W] = {{(ACC_W - SUM_W) {sum[SUM_W-1]}}, sum};
    end
  endgenerate

  // OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_lut_sp_valid  <= 1'b0;
      prs_lut_sp_mask   <= 3'b000;
      prs_lut_sp_value  <= {(3 * ACC_W) {1'b0}};
      prs_lut_sp_row    <= 24'd0;
      prs_lut_sp_token  <= 3'd0;
      prs_lut_sp_end    <= 1'b0;
      write_a_valid_s9  <= 1'b0;
      write_b_valid_s9  <= 1'b0;
      write_b_valid_s10 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_lut_sp_valid  <= 1'b0;
      prs_lut_sp_mask   <= 3'b000;
      prs_lut_sp_value  <= {(3 * ACC_W) {1'b0}};
      prs_lut_sp_row    <= 24'd0;
      prs_lut_sp_token  <= 3'd0;
      prs_lut_sp_end    <= 1'b0;
      write_a_valid_s9  <= 1'b0;
      write_b_valid_s9  <= 1'b0;
      write_b_valid_s10 <= 1'b0;
    end else begin
      prs_lut_sp_valid <= valid_s8 && emit_s8;
      if (valid_s8 && emit_s8) begin
        prs_lut_sp_mask  <= mask_s8;
        prs_lut_sp_value <= span_value;
        prs_lut_sp_row   <= {8'd0, rb_s8, r0_s8};
        prs_lut_sp_token <= token_s8;
        prs_lut_sp_end   <= end_s8;
      end
      write_a_valid_s9  <= valid_s8 && write_a_s8;
      write_b_valid_s9  <= valid_s8 && write_b_s8;
      write_b_valid_s10 <= write_b_valid_s9;
    end
  end

  // WRITE-BACK DATA
  always @(posedge clk) begin
    write_a_addr_s9  <= addr_a_s8;
    write_a_data_s9  <= word_a_s8;
    write_b_addr_s9  <= addr_b_s8;
    write_b_data_s9  <= current_word;
    write_b_addr_s10 <= write_b_addr_s9;
    write_b_data_s10 <= write_b_data_s9;
  end

endmodule
