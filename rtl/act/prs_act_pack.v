// Scratchpad writer: packs quantized groups into whole words and counts tokens.
module prs_act_pack #(
    parameter integer CHUNK_BYTES = 32  // 32 or 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     prs_act_accept,
    input  wire                     prs_seq_act_slot,
    input  wire [              3:0] prs_act_accept_batch,
    input  wire [             14:0] prs_act_accept_k_minus_1,
    input  wire                     prs_act_chunk_valid,
    output wire                     prs_act_chunk_ready,
    input  wire [8*CHUNK_BYTES-1:0] prs_act_chunk_data,
    output wire                     prs_act_wr_req,
    output wire [             10:0] prs_act_wr_word,
    output wire [            255:0] prs_act_wr_data,
    input  wire                     prs_act_wr_grant,
    output wire [             15:0] prs_act_wr_ptr,
    output wire [              5:0] prs_act_wr_bytes,
    output reg  [          2*4-1:0] prs_act_tokens,
    input  wire                     prs_seq_flush
);

  localparam integer WORD_BYTES = 32;
  localparam integer WORD_W = 8 * WORD_BYTES;
  localparam integer JOB_W = 1 + 4 + 15;
  localparam integer TOKEN_W = 3;
  localparam integer CHUNK_W = 8 * CHUNK_BYTES;
  localparam integer CHUNK_SHIFT = (CHUNK_BYTES == 32) ? 5 : 3;
  localparam integer BEAT_W = 15 - CHUNK_SHIFT;  // chunk of a token
  localparam integer COUNT_W = 4;
  localparam [5:0] FULL_BYTES = CHUNK_BYTES[5:0];

  integer             byte_index;

  // JOBS IN ORDER
  wire                job_valid;
  wire                job_ready;
  wire    [JOB_W-1:0] job_data;
  /* verilator lint_off UNUSEDSIGNAL */  // two jobs at most, the bound checker watches it
  wire                job_in_ready;
  wire    [      1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .in_valid (prs_act_accept),
      .in_ready (job_in_ready),
      .in_data  ({prs_seq_act_slot, prs_act_accept_batch, prs_act_accept_k_minus_1}),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (job_data),
      .count    (job_count)
  );

  wire job_slot = job_data[JOB_W-1];
  wire [3:0] job_batch = job_data[15+:4];
  wire [14:0] job_k_minus_1 = job_data[14:0];
  wire [BEAT_W-1:0] last_beat = job_k_minus_1[14:CHUNK_SHIFT];
  wire [5:0] last_bytes = {{(6 - CHUNK_SHIFT) {1'b0}}, job_k_minus_1[CHUNK_SHIFT-1:0]} + 6'd1;

  // WRITER STATE
  reg [15:0] wr_ptr;  // next byte of the ring
  reg [WORD_W-1:0] fill;  // word being filled, stale past its last chunk
  reg [BEAT_W-1:0] beat;
  reg [TOKEN_W-1:0] token;
  reg pending;  // token tail still to be written
  reg pending_slot;
  reg pending_job_end;

  wire [4:0] offset = wr_ptr[4:0];
  wire token_end = (beat == last_beat);
  wire [5:0] chunk_bytes = token_end ? last_bytes : FULL_BYTES;
  wire [6:0] fill_end = {2'b00, offset} + {1'b0, chunk_bytes};
  wire word_full = fill_end[5] || fill_end[6];
  wire spill = word_full && (fill_end != 7'd32);
  wire job_end = token_end && ({1'b0, token} == job_batch - 1'b1);
  wire [15:0] next_word_ptr = {wr_ptr[15:5] + 11'd1, 5'd0};

  // ROTATE AND MERGE
  // The chunk is turned by the offset modulo its size and repeated across the
  // word, so byte b holds chunk byte (b - offset) mod CHUNK_BYTES, both in this
  // word and in the spill to the next.
  wire [CHUNK_SHIFT+3:0] spin = {1'b0, offset[CHUNK_SHIFT-1:0], 3'b000};
  wire [CHUNK_W-1:0] spun = (prs_act_chunk_data << spin) |
                            (prs_act_chunk_data >> (CHUNK_W[CHUNK_SHIFT+3:0] - spin));
  wire [WORD_W-1:0] rotated = {(WORD_BYTES / CHUNK_BYTES) {spun}};
  reg [WORD_W-1:0] merged_full;
  reg [WORD_W-1:0] merged_part;

  always @(*) begin
    for (byte_index = 0; byte_index < WORD_BYTES; byte_index = byte_index + 1) begin
      if (byte_index < offset) begin
        merged_full[byte_index*8+:8] = fill[byte_index*8+:8];
      end else begin
        merged_full[byte_index*8+:8] = rotated[byte_index*8+:8];
      end
      if ((byte_index >= offset) && (byte_index < fill_end)) begin
        merged_part[byte_index*8+:8] = rotated[byte_index*8+:8];
      end else begin
        merged_part[byte_index*8+:8] = fill[byte_index*8+:8];
      end
    end
  end

  // WRITE PORT
  wire chunk_in = !pending && prs_act_chunk_valid && job_valid;
  wire chunk_write = word_full || token_end;
  wire consume = chunk_in && (!chunk_write || prs_act_wr_grant);

  assign prs_act_wr_req      = pending || (chunk_in && chunk_write);
  assign prs_act_wr_word     = wr_ptr[15:5];
  assign prs_act_wr_data     = pending ? fill : (word_full ? merged_full : merged_part);
  assign prs_act_chunk_ready = consume;
  assign job_ready           = consume && job_end;
  assign prs_act_wr_ptr      = wr_ptr;
  assign prs_act_wr_bytes    = consume ? chunk_bytes : 6'd0;

  always @(posedge clk) begin
    if (consume) begin
      fill <= word_full ? rotated : merged_part;
    end
  end

  // TOKEN COUNTS
  wire token_done = (consume && token_end && !(word_full && (fill_end != 7'd32))) ||
                    (pending && prs_act_wr_grant);
  wire done_slot = pending ? pending_slot : job_slot;

  // The next job starts on a new word, as the read issue reserved whole words
  // for this one. After a spill the pointer moves on once the spill is written.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr          <= 16'd0;
      beat            <= {BEAT_W{1'b0}};
      token           <= {TOKEN_W{1'b0}};
      pending         <= 1'b0;
      pending_slot    <= 1'b0;
      pending_job_end <= 1'b0;
      prs_act_tokens  <= 8'd0;
    end else if (prs_seq_flush) begin
      wr_ptr          <= 16'd0;
      beat            <= {BEAT_W{1'b0}};
      token           <= {TOKEN_W{1'b0}};
      pending         <= 1'b0;
      pending_slot    <= 1'b0;
      pending_job_end <= 1'b0;
      prs_act_tokens  <= 8'd0;
    end else begin
      if (consume) begin
        if (job_end && !spill) begin
          wr_ptr <= next_word_ptr;
        end else begin
          wr_ptr <= wr_ptr + {10'd0, chunk_bytes};
        end
        if (token_end) begin
          beat  <= {BEAT_W{1'b0}};
          token <= job_end ? {TOKEN_W{1'b0}} : token + 1'b1;
          if (spill) begin
            pending         <= 1'b1;
            pending_slot    <= job_slot;
            pending_job_end <= job_end;
          end
        end else begin
          beat <= beat + 1'b1;
        end
      end
      if (pending && prs_act_wr_grant) begin
        pending <= 1'b0;
        if (pending_job_end) begin
          wr_ptr <= next_word_ptr;
        end
      end
      if (prs_act_accept) begin
        prs_act_tokens[prs_seq_act_slot*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
      end
      if (token_done) begin
        prs_act_tokens[done_slot*COUNT_W+:COUNT_W] <=
            prs_act_tokens[done_slot*COUNT_W+:COUNT_W] + 1'b1;
      end
    end
  end

endmodule
