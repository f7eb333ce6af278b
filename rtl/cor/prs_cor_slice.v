// Slice values of two passes, their chunk sums and four value reads per cycle.
module prs_cor_slice (
    clk,
    rst_n,
    clear,
    qs_valid,
    qs_chunk,
    qs_data,
    qs_last,
    full,
    release_valid,
    release_buf,
    sum_buf,
    group_sums,
    rd_buf,
    rd_index,
    rd_values
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CHUNKS = PRS_QS_CHUNKS;
  localparam integer CHUNK_W = PRS_QS_CHUNK_W;
  localparam integer Q_W = 8;
  localparam integer CHUNK_BYTES = CHUNK_W / Q_W;
  localparam integer EIGHT_W = 11;  // sum of eight values
  localparam integer CSUM_W = 14;  // sum of 32 values
  localparam integer GSUM_W = 16;
  localparam integer READS = PRS_RES_ENTRIES;
  localparam integer INDEX_W = PRS_RES_INDEX_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;

  // chunks from the table builder
  input wire qs_valid;
  input wire [3:0] qs_chunk;
  input wire [CHUNK_W-1:0] qs_data;
  input wire qs_last;

  // buffer state
  output reg [1:0] full;  // slice complete and its sums registered
  input wire release_valid;
  input wire release_buf;

  // group sums of one buffer, 128 elements each
  input wire sum_buf;
  output wire [3*GSUM_W-1:0] group_sums;

  // value reads
  input wire rd_buf;
  input wire [READS*INDEX_W-1:0] rd_index;
  output wire [READS*Q_W-1:0] rd_values;

  reg fill_buf;  // buffer taking chunks

  genvar i;

  // VALUES
  // Every chunk loads whole on its own gated clock, so the store has no
  // enable muxes. A chunk index of 12 or more matches no entry and is dropped.
  wire [CHUNK_W-1:0] values0[0:CHUNKS-1];
  wire [CHUNK_W-1:0] values1[0:CHUNKS-1];
  reg [CHUNKS-1:0] present0;
  reg [CHUNKS-1:0] present1;

  wire take = qs_valid && (qs_chunk < CHUNKS[3:0]);

  generate
    for (i = 0; i < CHUNKS; i = i + 1) begin : g_value
      wire hit = take && (qs_chunk == i);

      prs_gated_reg #(
          .WIDTH(CHUNK_W)
      ) u_value0 (
          .clk (clk),
          .load(hit && !fill_buf),
          .d   (qs_data),
          .q   (values0[i])
      );

      prs_gated_reg #(
          .WIDTH(CHUNK_W)
      ) u_value1 (
          .clk (clk),
          .load(hit && fill_buf),
          .d   (qs_data),
          .q   (values1[i])
      );
    end
  endgenerate

  // CHUNK SUMS
  reg                  sum_valid_s1;
  reg                  sum_valid_s2;
  reg                  done_s3;
  reg                  done_buf_s3;
  reg                  sum_last_s1;
  reg                  sum_last_s2;
  reg                  sum_buf_s1;
  reg                  sum_buf_s2;
  reg  [          3:0] sum_chunk_s1;
  reg  [          3:0] sum_chunk_s2;
  reg  [4*EIGHT_W-1:0] eights_s2;

  wire [  CHUNK_W-1:0] sum_data_s1;
  wire [   CSUM_W-1:0] csum0        [0:CHUNKS-1];
  wire [   CSUM_W-1:0] csum1        [0:CHUNKS-1];
  wire [4*EIGHT_W-1:0] eights_s1;

  prs_gated_reg #(
      .WIDTH(CHUNK_W)
  ) u_sum_data (
      .clk (clk),
      .load(take),
      .d   (qs_data),
      .q   (sum_data_s1)
  );

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_eight
      wire [EIGHT_W-1:0] part[0:7];
      genvar b;
      for (b = 0; b < 8; b = b + 1) begin : g_byte
        assign part[b] = {
          {(EIGHT_W - Q_W) {sum_data_s1[(8*i+b)*Q_W+Q_W-1]}}, sum_data_s1[(8*i+b)*Q_W+:Q_W]
        };
      end
      assign eights_s1[i*EIGHT_W+:EIGHT_W] = ((part[0] + part[1]) + (part[2] + part[3])) +
                                             ((part[4] + part[5]) + (part[6] + part[7]));
    end
  endgenerate

  wire [CSUM_W-1:0] eight_wide[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_wide
      assign eight_wide[i] = {
        {(CSUM_W - EIGHT_W) {eights_s2[i*EIGHT_W+EIGHT_W-1]}}, eights_s2[i*EIGHT_W+:EIGHT_W]
      };
    end
  endgenerate

  wire [CSUM_W-1:0] chunk_sum_s2 = (eight_wide[0] + eight_wide[1]) +
                                   (eight_wide[2] + eight_wide[3]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s1 <= 1'b0;
      sum_valid_s2 <= 1'b0;
      done_s3      <= 1'b0;
      done_buf_s3  <= 1'b0;
    end else if (clear) begin
      sum_valid_s1 <= 1'b0;
      sum_valid_s2 <= 1'b0;
      done_s3      <= 1'b0;
    end else begin
      sum_valid_s1 <= take;
      sum_valid_s2 <= sum_valid_s1;
      done_s3      <= sum_valid_s2 && sum_last_s2;
      done_buf_s3  <= sum_buf_s2;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      sum_chunk_s1 <= qs_chunk;
      sum_buf_s1   <= fill_buf;
      sum_last_s1  <= qs_last;
    end
    if (sum_valid_s1) begin
      eights_s2    <= eights_s1;
      sum_chunk_s2 <= sum_chunk_s1;
      sum_buf_s2   <= sum_buf_s1;
      sum_last_s2  <= sum_last_s1;
    end
  end

  generate
    for (i = 0; i < CHUNKS; i = i + 1) begin : g_csum
      wire hit = sum_valid_s2 && (sum_chunk_s2 == i);

      prs_gated_reg #(
          .WIDTH(CSUM_W)
      ) u_csum0 (
          .clk (clk),
          .load(hit && !sum_buf_s2),
          .d   (chunk_sum_s2),
          .q   (csum0[i])
      );

      prs_gated_reg #(
          .WIDTH(CSUM_W)
      ) u_csum1 (
          .clk (clk),
          .load(hit && sum_buf_s2),
          .d   (chunk_sum_s2),
          .q   (csum1[i])
      );
    end
  endgenerate

  // BUFFER STATE
  // A buffer counts as full once its group sums include the last chunk, and
  // chunks it never received read as zero in them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full     <= 2'b00;
      fill_buf <= 1'b0;
      present0 <= {CHUNKS{1'b0}};
      present1 <= {CHUNKS{1'b0}};
    end else if (clear) begin
      full     <= 2'b00;
      fill_buf <= 1'b0;
      present0 <= {CHUNKS{1'b0}};
      present1 <= {CHUNKS{1'b0}};
    end else begin
      if (take && qs_last) begin
        fill_buf <= !fill_buf;
      end
      if (release_valid && !release_buf) begin
        full[0]  <= 1'b0;
        present0 <= {CHUNKS{1'b0}};
      end else if (take && !fill_buf) begin
        present0[qs_chunk] <= 1'b1;
      end
      if (release_valid && release_buf) begin
        full[1]  <= 1'b0;
        present1 <= {CHUNKS{1'b0}};
      end else if (take && fill_buf) begin
        present1[qs_chunk] <= 1'b1;
      end
      if (done_s3) begin
        full[done_buf_s3] <= 1'b1;
      end
    end
  end

  // GROUP SUMS
  // Both buffers keep their sums in registers, a cycle behind the chunk sums,
  // so a pass starts without an adder tree in front of its operands.
  reg  [3*GSUM_W-1:0] gsum0;
  reg  [3*GSUM_W-1:0] gsum1;

  wire [3*GSUM_W-1:0] gsum0_next;
  wire [3*GSUM_W-1:0] gsum1_next;

  generate
    for (i = 0; i < 3; i = i + 1) begin : g_group
      wire [CSUM_W-1:0] kept0[0:3];
      wire [CSUM_W-1:0] kept1[0:3];
      wire [GSUM_W-1:0] wide0[0:3];
      wire [GSUM_W-1:0] wide1[0:3];
      genvar c;
      for (c = 0; c < 4; c = c + 1) begin : g_chunk
        assign kept0[c] = present0[4*i+c] ? csum0[4*i+c] : {CSUM_W{1'b0}};
        assign kept1[c] = present1[4*i+c] ? csum1[4*i+c] : {CSUM_W{1'b0}};
        assign wide0[c] = {{(GSUM_W - CSUM_W) {kept0[c][CSUM_W-1]}}, kept0[c]};
        assign wide1[c] = {{(GSUM_W - CSUM_W) {kept1[c][CSUM_W-1]}}, kept1[c]};
      end
      assign gsum0_next[i*GSUM_W+:GSUM_W] = (wide0[0] + wide0[1]) + (wide0[2] + wide0[3]);
      assign gsum1_next[i*GSUM_W+:GSUM_W] = (wide1[0] + wide1[1]) + (wide1[2] + wide1[3]);
    end
  endgenerate

  always @(posedge clk) begin
    gsum0 <= gsum0_next;
    gsum1 <= gsum1_next;
  end

  assign group_sums = sum_buf ? gsum1 : gsum0;

  // BUFFER SELECT
  // The buffer is chosen once for all four reads.
  wire [CHUNK_W-1:0] slice_chunk[0:CHUNKS-1];

  generate
    for (i = 0; i < CHUNKS; i = i + 1) begin : g_slice
      assign slice_chunk[i] = ({CHUNK_W{rd_buf}} & values1[i]) | ({CHUNK_W{!rd_buf}} & values0[i]);
    end
  endgenerate

  // VALUE READS
  // Each read is written as an AND-OR on one-hot byte and chunk lines to keep
  // the area down, instead of an indexed part-select. Indices past the slice
  // raise no chunk line and read zero.
  generate
    for (i = 0; i < READS; i = i + 1) begin : g_read
      wire [    INDEX_W-1:0] index = rd_index[i*INDEX_W+:INDEX_W];
      wire [CHUNK_BYTES-1:0] byte_hit;
      wire [     CHUNKS-1:0] chunk_hit;
      wire [ CHUNKS*Q_W-1:0] chunk_value;
      genvar b;
      genvar c;
      genvar q;

      for (b = 0; b < CHUNK_BYTES; b = b + 1) begin : g_byte_hit
        assign byte_hit[b] = (index[4:0] == b);
      end

      for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
        assign chunk_hit[c] = (index[8:5] == c);

        for (q = 0; q < Q_W; q = q + 1) begin : g_bit
          wire [CHUNK_BYTES-1:0] column;

          for (b = 0; b < CHUNK_BYTES; b = b + 1) begin : g_term
            assign column[b] = byte_hit[b] && slice_chunk[c][b*Q_W+q];
          end

          assign chunk_value[c*Q_W+q] = chunk_hit[c] && (|column);
        end
      end

      for (q = 0; q < Q_W; q = q + 1) begin : g_value_bit
        wire [CHUNKS-1:0] column;

        for (c = 0; c < CHUNKS; c = c + 1) begin : g_term
          assign column[c] = chunk_value[c*Q_W+q];
        end

        assign rd_values[i*Q_W+q] = |column;
      end
    end
  endgenerate

endmodule
