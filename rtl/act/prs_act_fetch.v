// Activation read issue: job commands, scratchpad reservation and AR bursts.
module prs_act_fetch (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_act_valid,
    prs_act_cmd_ready,
    prs_seq_act_slot,
    prs_act_accept,
    prs_act_accept_batch,
    prs_act_accept_k_minus_1,
    prs_act_ar_valid,
    prs_seq_act_ar_ready,
    prs_act_ar_addr,
    prs_act_ar_len,
    prs_act_tag_valid,
    prs_act_tag_pop,
    prs_act_tag_addr,
    prs_act_tag_len,
    prs_act_tag_beat,
    prs_act_tag_token,
    prs_act_tag_slot,
    prs_act_tag_pass,
    prs_act_tag_tlast,
    prs_act_tag_jlast,
    prs_act_tag_nlast,
    prs_act_base,
    prs_act_occupancy,
    prs_act_head,
    prs_tbl_free_valid,
    prs_tbl_free_bytes,
    prs_act_buf_pop,
    prs_act_halt,
    prs_seq_flush_req,
    prs_seq_flush,
    prs_act_idle
);

  parameter integer ADDR_W = 40;
  parameter integer BUF_DEPTH = 512;  // beats the buffer behind the checks can take

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TOKEN_W = 3;
  localparam integer BEAT_W = 10;  // beat of a token, up to 1,024 beats
  localparam integer LEN_W = 4;
  localparam integer NLAST_W = 6;  // values in the last beat of a token, 1..32
  localparam integer SPACE_W = 17;
  localparam integer WORD_SHIFT = 5;  // scratchpad words of 32 bytes
  localparam integer QBUF_W = 10;
  localparam integer TAG_DEPTH = 16;
  localparam integer TAG_CNT_W = 5;

  // TAG FIELDS
  // Tags carry neither the address nor the size of a token's last beat. The
  // pop side takes both from the job record of the head tag's slot.
  localparam integer TAG_LEN = 0;
  localparam integer TAG_BEAT = TAG_LEN + LEN_W;
  localparam integer TAG_TOKEN = TAG_BEAT + BEAT_W;
  localparam integer TAG_SLOT = TAG_TOKEN + TOKEN_W;
  localparam integer TAG_PASS = TAG_SLOT + 1;
  localparam integer TAG_TLAST = TAG_PASS + 1;
  localparam integer TAG_JLAST = TAG_TLAST + 1;
  localparam integer TAG_W = TAG_JLAST + 1;

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SETUP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  localparam [SPACE_W-1:0] SPAD_BYTES = PRS_SPAD_BYTES[SPACE_W-1:0];
  localparam integer QBUF_ROOM_INT = BUF_DEPTH - PRS_WF_BURST_BEATS;  // room for a whole burst
  localparam [QBUF_W-1:0] QBUF_ROOM = QBUF_ROOM_INT[QBUF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  input wire prs_seq_act_valid;
  output reg prs_act_cmd_ready;
  input wire prs_seq_act_slot;
  output wire prs_act_accept;
  output wire [3:0] prs_act_accept_batch;
  output wire [14:0] prs_act_accept_k_minus_1;  // K - 1 fits 15 bits
  output reg prs_act_ar_valid;
  input wire prs_seq_act_ar_ready;
  output reg [ADDR_W-1:0] prs_act_ar_addr;
  output reg [7:0] prs_act_ar_len;
  output wire prs_act_tag_valid;
  input wire prs_act_tag_pop;
  output wire [ADDR_W-1:0] prs_act_tag_addr;
  output wire [LEN_W-1:0] prs_act_tag_len;
  output wire [BEAT_W-1:0] prs_act_tag_beat;
  output wire [TOKEN_W-1:0] prs_act_tag_token;
  output wire prs_act_tag_slot;
  output wire prs_act_tag_pass;
  output wire prs_act_tag_tlast;
  output wire prs_act_tag_jlast;
  output wire [NLAST_W-1:0] prs_act_tag_nlast;
  output reg [2*16-1:0] prs_act_base;
  output reg [SPACE_W-1:0] prs_act_occupancy;
  output reg [15:0] prs_act_head;
  input wire prs_tbl_free_valid;
  input wire [16:0] prs_tbl_free_bytes;
  input wire prs_act_buf_pop;
  input wire prs_act_halt;
  input wire prs_seq_flush_req;
  input wire prs_seq_flush;
  output reg prs_act_idle;

  // JOB RECORDS
  /* verilator lint_off UNUSEDSIGNAL */  // the unit reads four fields of the record
  wire [PRS_JI_W-1:0] record = prs_seq_act_slot ? prs_seq_job_info[2*PRS_JI_W-1:PRS_JI_W]
                                                : prs_seq_job_info[PRS_JI_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*ADDR_W-1:0] slot_base_r;  // fields of both slots, kept from their commands
  reg [2*32-1:0] slot_stride_r;
  reg [2*5-1:0] slot_k_low_r;

  assign prs_act_accept           = prs_seq_act_valid && prs_act_cmd_ready;
  assign prs_act_accept_batch     = record[PRS_JI_BATCH+:4];
  // Taken from the low 15 bits of K, which wrap to 32,767 for K = 32,768.
  assign prs_act_accept_k_minus_1 = record[PRS_JI_K+:15] - 15'd1;

  // JOB STATE
  reg [1:0] state;
  reg slot_r;
  reg [3:0] batch_r;
  reg [15:0] k_r;
  reg [ADDR_W-1:0] token_addr_r;
  reg [ADDR_W-1:0] cur_addr_r;
  reg [31:0] stride_r;
  reg [BEAT_W:0] beats_r;  // beats per token
  reg [BEAT_W:0] remain_r;  // beats of the current pass still to request
  reg [BEAT_W-1:0] beat_r;
  reg [TOKEN_W-1:0] token_r;
  reg pass_r;
  reg reserved_r;
  reg [SPACE_W-1:0] job_bytes_r;
  reg [SPACE_W-1:0] job_space_r;  // job_bytes_r rounded up to whole words
  reg space_fit_r;
  reg [QBUF_W-1:0] qbuf_used_r;

  // NEXT BURST
  wire [6:0] page_left = 7'd64 - {1'b0, cur_addr_r[11:6]};
  wire [4:0] up_to_16 = (remain_r < 11'd16) ? remain_r[4:0] : 5'd16;
  wire [4:0] burst_beats = (page_left < {2'b00, up_to_16}) ? page_left[4:0] : up_to_16;
  wire token_end = (remain_r == {6'd0, burst_beats});
  wire job_end = token_end && pass_r && (token_r == batch_r[TOKEN_W-1:0] - 1'b1);
  wire need_space = pass_r && !reserved_r;

  wire tag_ready;
  wire [TAG_CNT_W-1:0] tag_count;
  wire ar_free = !prs_act_ar_valid || prs_seq_act_ar_ready;

  // The scratchpad check reads last cycle's occupancy. Frees only lower it,
  // and the first second-pass burst is at least one cycle into the job.
  wire issue = (state == ST_RUN) && ar_free && tag_ready && !prs_seq_flush_req && !prs_act_halt &&
               (!need_space || space_fit_r) && (!pass_r || (qbuf_used_r <= QBUF_ROOM));

  wire [TAG_W-1:0] tag_in;
  wire [TAG_W-1:0] tag_out;

  assign tag_in[TAG_LEN+:LEN_W]     = burst_beats[LEN_W-1:0] - 1'b1;
  assign tag_in[TAG_BEAT+:BEAT_W]   = beat_r;
  assign tag_in[TAG_TOKEN+:TOKEN_W] = token_r;
  assign tag_in[TAG_SLOT]           = slot_r;
  assign tag_in[TAG_PASS]           = pass_r;
  assign tag_in[TAG_TLAST]          = token_end;
  assign tag_in[TAG_JLAST]          = job_end;

  // BURST TAGS
  prs_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH),
      .CNT_W(TAG_CNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .in_valid (issue),
      .in_ready (tag_ready),
      .in_data  (tag_in),
      .out_valid(prs_act_tag_valid),
      .out_ready(prs_act_tag_pop),
      .out_data (tag_out),
      .count    (tag_count)
  );

  assign prs_act_tag_len   = tag_out[TAG_LEN+:LEN_W];
  assign prs_act_tag_beat  = tag_out[TAG_BEAT+:BEAT_W];
  assign prs_act_tag_token = tag_out[TAG_TOKEN+:TOKEN_W];
  assign prs_act_tag_slot  = tag_out[TAG_SLOT];
  assign prs_act_tag_pass  = tag_out[TAG_PASS];
  assign prs_act_tag_tlast = tag_out[TAG_TLAST];
  assign prs_act_tag_jlast = tag_out[TAG_JLAST];

  // A token of K values ends with a beat of K mod 32 values, or 32.
  wire [4:0] head_k_low = slot_k_low_r[prs_act_tag_slot*5+:5];
  assign prs_act_tag_nlast = (head_k_low == 5'd0) ? 6'd32 : {1'b0, head_k_low};

  // ISSUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      prs_act_cmd_ready <= 1'b0;
      prs_act_ar_valid  <= 1'b0;
      prs_act_ar_addr   <= {ADDR_W{1'b0}};
      prs_act_ar_len    <= 8'd0;
      slot_r            <= 1'b0;
      batch_r           <= 4'd0;
      k_r               <= 16'd0;
      token_addr_r      <= {ADDR_W{1'b0}};
      cur_addr_r        <= {ADDR_W{1'b0}};
      stride_r          <= 32'd0;
      beats_r           <= {(BEAT_W + 1) {1'b0}};
      remain_r          <= {(BEAT_W + 1) {1'b0}};
      beat_r            <= {BEAT_W{1'b0}};
      token_r           <= {TOKEN_W{1'b0}};
      pass_r            <= 1'b0;
      reserved_r        <= 1'b0;
    end else if (prs_seq_flush) begin
      state             <= ST_IDLE;
      prs_act_cmd_ready <= 1'b0;
      prs_act_ar_valid  <= 1'b0;
      reserved_r        <= 1'b0;
      pass_r            <= 1'b0;
      token_r           <= {TOKEN_W{1'b0}};
    end else begin
      prs_act_cmd_ready <= (state == ST_IDLE) && !prs_act_accept && !prs_act_halt &&
                           !prs_seq_flush_req;

      if (prs_act_accept) begin
        state        <= ST_SETUP;
        slot_r       <= prs_seq_act_slot;
        batch_r      <= prs_act_accept_batch;
        k_r          <= record[PRS_JI_K+:16];
        token_addr_r <= record[PRS_JI_X_ADDR+:ADDR_W];
        cur_addr_r   <= record[PRS_JI_X_ADDR+:ADDR_W];
        stride_r     <= record[PRS_JI_X_STRIDE+:32];
        token_r      <= {TOKEN_W{1'b0}};
        pass_r       <= 1'b0;
        beat_r       <= {BEAT_W{1'b0}};
        reserved_r   <= 1'b0;
      end

      if (state == ST_SETUP) begin
        state    <= ST_RUN;
        beats_r  <= k_r[15:5] + {10'd0, (k_r[4:0] != 5'd0)};
        remain_r <= k_r[15:5] + {10'd0, (k_r[4:0] != 5'd0)};
      end

      if (issue) begin
        prs_act_ar_valid <= 1'b1;
        prs_act_ar_addr  <= cur_addr_r;
        prs_act_ar_len   <= {3'd0, burst_beats} - 8'd1;
        if (need_space) begin
          reserved_r <= 1'b1;
        end
        if (token_end) begin
          remain_r <= beats_r;
          beat_r   <= {BEAT_W{1'b0}};
          pass_r   <= !pass_r;
          if (pass_r) begin
            token_r      <= token_r + 1'b1;
            token_addr_r <= token_addr_r + {{(ADDR_W - 32) {1'b0}}, stride_r};
            cur_addr_r   <= token_addr_r + {{(ADDR_W - 32) {1'b0}}, stride_r};
          end else begin
            cur_addr_r <= token_addr_r;
          end
          if (job_end) begin
            state <= ST_IDLE;
          end
        end else begin
          remain_r   <= remain_r - {6'd0, burst_beats};
          beat_r     <= beat_r + {5'd0, burst_beats};
          cur_addr_r <= cur_addr_r + {{(ADDR_W - 11) {1'b0}}, burst_beats, 6'd0};
        end
      end else if (prs_seq_act_ar_ready) begin
        prs_act_ar_valid <= 1'b0;
      end
    end
  end

  // SCRATCHPAD SPACE
  // Jobs are placed back to back in the ring, so a slot's base is the head at
  // the command even though its space is reserved later.
  wire reserve = issue && need_space;

  // Every job takes whole words, because the writer has no byte enables and
  // fills the rest of a job's last word with stale bytes. The occupancy is
  // then whole words too, so the fit test can keep the exact byte count.
  // The rounded size is registered, which is in time because a job issues a
  // first-pass burst before its reservation.
  wire [SPACE_W-WORD_SHIFT-1:0] job_words = job_bytes_r[SPACE_W-1:WORD_SHIFT] +
      {{(SPACE_W - WORD_SHIFT - 1) {1'b0}}, (job_bytes_r[WORD_SHIFT-1:0] != {WORD_SHIFT{1'b0}})};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_base      <= 32'd0;
      prs_act_head      <= 16'd0;
      prs_act_occupancy <= {SPACE_W{1'b0}};
      job_bytes_r       <= {SPACE_W{1'b0}};
      job_space_r       <= {SPACE_W{1'b0}};
      space_fit_r       <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_base      <= 32'd0;
      prs_act_head      <= 16'd0;
      prs_act_occupancy <= {SPACE_W{1'b0}};
      space_fit_r       <= 1'b0;
    end else begin
      if (prs_act_accept) begin
        prs_act_base[prs_seq_act_slot*16+:16] <= prs_act_head;
      end
      if (state == ST_SETUP) begin
        job_bytes_r <= batch_r * k_r;
      end
      job_space_r <= {job_words, {WORD_SHIFT{1'b0}}};
      space_fit_r <= ({1'b0, prs_act_occupancy} + {1'b0, job_bytes_r}) <= {1'b0, SPAD_BYTES};
      if (reserve) begin
        prs_act_head <= prs_act_head + job_space_r[15:0];
      end
      prs_act_occupancy <= prs_act_occupancy + (reserve ? job_space_r : {SPACE_W{1'b0}}) -
                           (prs_tbl_free_valid ? prs_tbl_free_bytes : {SPACE_W{1'b0}});
    end
  end

  // BUFFER ROOM
  // The pop is counted a cycle late because with 96 lanes it comes from the
  // scratchpad write grant, which follows the table builder's read address.
  // The count is then high for a cycle, which can only hold a burst back.
  reg buf_pop_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pop_r   <= 1'b0;
      qbuf_used_r <= {QBUF_W{1'b0}};
    end else if (prs_seq_flush) begin
      buf_pop_r   <= 1'b0;
      qbuf_used_r <= {QBUF_W{1'b0}};
    end else begin
      buf_pop_r <= prs_act_buf_pop;
      qbuf_used_r <= qbuf_used_r + ((issue && pass_r) ? {5'd0, burst_beats} : {QBUF_W{1'b0}}) -
                     {{(QBUF_W - 1) {1'b0}}, buf_pop_r};
    end
  end

  // TAG ADDRESS
  // The pop side takes the base, stride and K of the head tag's slot from
  // copies loaded when the slot's command is accepted, so it does not read
  // the job record after that. A slot is accepted again only once the tags
  // of its previous job have left, which the bound checker asserts. Beats
  // after an error are dropped and the flush restarts the tracking.
  reg head_fresh;  // head tag starts a job
  reg [ADDR_W-1:0] head_token_addr;
  reg [ADDR_W-1:0] head_addr;

  always @(posedge clk) begin
    if (prs_act_accept) begin
      slot_base_r[prs_seq_act_slot*ADDR_W+:ADDR_W] <= record[PRS_JI_X_ADDR+:ADDR_W];
      slot_stride_r[prs_seq_act_slot*32+:32]       <= record[PRS_JI_X_STRIDE+:32];
      slot_k_low_r[prs_seq_act_slot*5+:5]          <= record[PRS_JI_K+:5];
    end
  end

  wire [ADDR_W-1:0] head_x_addr = slot_base_r[prs_act_tag_slot*ADDR_W+:ADDR_W];
  wire [ADDR_W-1:0] head_stride = {{(ADDR_W - 32) {1'b0}}, slot_stride_r[prs_act_tag_slot*32+:32]};
  wire [ADDR_W-1:0] head_token_start = head_fresh ? head_x_addr : head_token_addr;

  assign prs_act_tag_addr = head_fresh ? head_x_addr : head_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fresh      <= 1'b1;
      head_token_addr <= {ADDR_W{1'b0}};
      head_addr       <= {ADDR_W{1'b0}};
    end else if (prs_seq_flush) begin
      head_fresh <= 1'b1;
    end else if (prs_act_tag_pop) begin
      head_fresh <= prs_act_tag_jlast;
      if (!prs_act_tag_tlast) begin
        head_token_addr <= head_token_start;
        head_addr       <= prs_act_tag_addr +
                           {{(ADDR_W - LEN_W - 7) {1'b0}}, {1'b0, prs_act_tag_len} + 5'd1, 6'd0};
      end else if (prs_act_tag_pass) begin
        head_token_addr <= head_token_start + head_stride;
        head_addr       <= head_token_start + head_stride;
      end else begin
        head_token_addr <= head_token_start;
        head_addr       <= head_token_start;
      end
    end
  end

  // IDLE
  // Built from next-cycle values so that an AR loaded in the cycle before a
  // flush request is never hidden behind a stale idle.
  wire ar_valid_next = issue || (prs_act_ar_valid && !prs_seq_act_ar_ready);
  wire [TAG_CNT_W-1:0] tag_count_next = tag_count + {{(TAG_CNT_W - 1) {1'b0}}, issue} -
                                        {{(TAG_CNT_W - 1) {1'b0}}, prs_act_tag_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_idle <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_idle <= 1'b1;
    end else begin
      prs_act_idle <= !ar_valid_next && (tag_count_next == {TAG_CNT_W{1'b0}});
    end
  end

endmodule
