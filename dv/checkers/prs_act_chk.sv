// Bound checker of the activation unit.
module prs_act_chk #(
    parameter integer ADDR_W = 40,
    parameter integer BUF_DEPTH = 512,
    parameter integer JI_W = 309,
    parameter integer JI_BATCH = 0,
    parameter integer JI_K = 21
) (
    input wire              clk,
    input wire              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // batch and K of the job record only
    input wire [2*JI_W-1:0] prs_seq_job_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              prs_seq_act_valid,
    input wire              prs_act_cmd_ready,
    input wire              prs_seq_act_slot,
    input wire              prs_act_ar_valid,
    input wire              prs_seq_act_ar_ready,
    input wire [ADDR_W-1:0] prs_act_ar_addr,
    input wire [       7:0] prs_act_ar_len,
    input wire              prs_seq_act_r_valid,
    input wire              prs_seq_act_r_last,
    input wire              prs_act_st_valid,
    input wire              prs_act_accept,
    input wire [  2*16-1:0] prs_act_base,
    input wire [   2*4-1:0] prs_act_tokens,
    input wire              prs_tbl_free_valid,
    input wire [      16:0] prs_tbl_free_bytes,
    input wire              prs_seq_flush_req,
    input wire              prs_seq_flush,
    input wire              prs_act_idle,
    input wire              prs_act_tag_valid,
    input wire              prs_act_tag_pop,
    input wire [ADDR_W-1:0] prs_act_tag_addr,
    input wire              prs_act_halt,
    input wire [      16:0] prs_act_occupancy,
    input wire [      15:0] prs_act_head,
    input wire              prs_act_quant_valid_s3,
    input wire              prs_act_slot_s3,
    input wire [       2:0] prs_act_token_s3,
    input wire [      15:0] prs_act_absmax_done,
    input wire [      15:0] prs_act_tsum_done,
    input wire              tsum_write,
    input wire [       3:0] tsum_index,
    input wire [       3:0] prs_act_accept_batch,
    input wire              prs_act_q_push,
    input wire              prs_act_q_room,
    input wire              prs_act_buf_push,
    input wire [       9:0] prs_act_buf_count,
    input wire [      15:0] prs_act_wr_ptr,
    input wire [       5:0] prs_act_wr_bytes,
    input wire [      10:0] prs_act_wr_word,
    input wire              prs_act_wr_grant
);

  localparam [16:0] SPAD_BYTES = 17'd65536;
  localparam [16:0] WORD_BYTES = 17'd32;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (!prs_act_ar_valid && !prs_act_cmd_ready &&
                                              !prs_act_st_valid));

  // COMMAND HANDSHAKE
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_seq_act_valid && !prs_act_cmd_ready) |=> (prs_seq_act_valid && $stable(
      prs_seq_act_slot
  )));

  // AR CHANNEL
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_act_ar_valid && !prs_seq_act_ar_ready) |=>
      (prs_act_ar_valid && $stable(
      prs_act_ar_addr
  ) && $stable(
      prs_act_ar_len
  )));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) prs_act_ar_valid |-> (prs_act_ar_len < 8'd16));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_act_ar_valid |-> (prs_act_ar_addr[5:0] == 6'd0));

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_act_ar_valid |-> ({1'b0, prs_act_ar_addr[11:0]} + {prs_act_ar_len[5:0] + 7'd1, 6'd0} <=
                            13'd4096));

  // R CHANNEL
  // Every beat belongs to a burst that was requested, and the burst ends
  // where its length says.
  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_act_r_valid |-> prs_act_tag_valid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_seq_act_r_valid |-> (prs_seq_act_r_last == prs_act_tag_pop));

  // The pop side tracks the burst addresses itself, so each popped tag must
  // name the address its burst was requested at. Beats after an error are
  // dropped unread, so the check stops with the halt and while a flush is
  // requested.
  logic [ADDR_W-1:0] ar_queue[$];
  logic              expected_valid;
  logic [ADDR_W-1:0] expected_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_queue.delete();
    end else if (prs_seq_flush) begin
      ar_queue.delete();
    end else begin
      if (prs_act_tag_pop && (ar_queue.size() != 0)) begin
        void'(ar_queue.pop_front());
      end
      if (prs_act_ar_valid && prs_seq_act_ar_ready) begin
        ar_queue.push_back(prs_act_ar_addr);
      end
    end
  end

  always_comb begin
    expected_valid = (ar_queue.size() != 0);
    expected_addr  = expected_valid ? ar_queue[0] : '0;
  end

  a_tag_addr :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush_req || prs_seq_flush ||
                                                prs_act_halt)
      prs_act_tag_pop |-> (expected_valid && (prs_act_tag_addr == expected_addr)));

  a_idle_means_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_act_idle |-> (!prs_act_ar_valid && !prs_act_tag_valid));

  // SCRATCHPAD SPACE
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prs_act_occupancy <= SPAD_BYTES);

  a_free_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_tbl_free_valid |-> (prs_tbl_free_bytes <= prs_act_occupancy));

  // Every region is whole words, so the head and the occupancy are as well.
  a_whole_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prs_act_head[4:0] == 5'd0) && (prs_act_occupancy[4:0] == 5'd0));

  a_free_whole_words :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_tbl_free_valid |-> (prs_tbl_free_bytes[4:0] == 5'd0));

  // SCRATCHPAD WRITES
  // The RAM has no byte enables, so every written word must lie whole inside
  // the reserved bytes and inside its own job's region, which is B * K
  // rounded up to whole words from the job's base. The writer takes jobs in
  // command order. A write that takes no chunk is the spill of the last
  // chunk taken and belongs to that chunk's job.
  /* verilator lint_off UNUSEDSIGNAL */  // batch and K of the record only
  wire [JI_W-1:0] record = prs_seq_act_slot ? prs_seq_job_info[JI_W+:JI_W]
                                            : prs_seq_job_info[0+:JI_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [16:0] record_bytes = 17'(record[JI_BATCH+:4]) * 17'(record[JI_K+:16]);  // at most 65,536

  logic [17:0] job_queue[$];  // slot and B * K of the jobs still to be written
  logic [16:0] job_taken;  // bytes of the head job taken so far
  logic [17:0] spill_job;
  logic job_known;
  logic [17:0] head_job;

  always_comb begin
    job_known = (job_queue.size() != 0);
    head_job  = job_known ? job_queue[0] : '0;
  end

  wire        chunk_taken = (prs_act_wr_bytes != 6'd0);
  wire [17:0] write_job = chunk_taken ? head_job : spill_job;
  wire [16:0] write_job_bytes = write_job[16:0];
  wire [16:0] write_region = {write_job_bytes[16:5] + 12'(write_job_bytes[4:0] != 5'd0), 5'd0};
  wire [15:0] write_base = write_job[17] ? prs_act_base[16+:16] : prs_act_base[0+:16];
  wire [15:0] word_start = {prs_act_wr_word, 5'd0};
  wire [15:0] oldest = prs_act_head - prs_act_occupancy[15:0];
  wire [15:0] reserved_offset = word_start - oldest;
  wire [15:0] region_offset = word_start - write_base;
  wire [15:0] pointer_offset = prs_act_wr_ptr - write_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_queue.delete();
      job_taken <= 17'd0;
      spill_job <= 18'd0;
    end else if (prs_seq_flush) begin
      job_queue.delete();
      job_taken <= 17'd0;
      spill_job <= 18'd0;
    end else begin
      if (chunk_taken && job_known) begin
        spill_job <= head_job;
        if (job_taken + 17'(prs_act_wr_bytes) == head_job[16:0]) begin
          void'(job_queue.pop_front());
          job_taken <= 17'd0;
        end else begin
          job_taken <= job_taken + 17'(prs_act_wr_bytes);
        end
      end
      if (prs_act_accept) begin
        job_queue.push_back({prs_seq_act_slot, record_bytes});
      end
    end
  end

  a_chunk_has_job :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush) chunk_taken |-> job_known);

  // A job's bytes are taken in order from its base.
  a_chunk_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (chunk_taken && job_known) |-> ({1'b0, pointer_offset} == job_taken));

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_wr_grant |-> (({1'b0, reserved_offset} + WORD_BYTES) <= prs_act_occupancy));

  a_write_own_region :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_wr_grant |-> (({1'b0, region_offset} + WORD_BYTES) <= write_region));

  // BUFFERS
  // The buffer behind the checks holds q beats with 96 lanes and checked
  // beats with 24, and the read issue keeps room for every burst.
  localparam [9:0] BUF_FULL = BUF_DEPTH[9:0];

  a_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_act_buf_push |-> (prs_act_buf_count < BUF_FULL));

  a_q_room :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_q_push |-> prs_act_q_room);

  // ORDER OF RESULTS
  a_absmax_before_quant :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_quant_valid_s3 |=> prs_act_absmax_done[$past(
      {prs_act_slot_s3, prs_act_token_s3}
  )]);

  // TOKEN SUMS WRITTEN
  // The sums have no reset, so their writes are tracked here. A slot's bits
  // clear when it takes its next job. A write in that same cycle counts for
  // the new job, so the job's own write of that token fails a_tsum_once.
  reg [15:0] tsum_written;
  reg [3:0] slot_batch[0:1];  // batch of the slot's job

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsum_written  <= 16'd0;
      slot_batch[0] <= 4'd0;
      slot_batch[1] <= 4'd0;
    end else if (prs_seq_flush) begin
      tsum_written  <= 16'd0;
      slot_batch[0] <= 4'd0;
      slot_batch[1] <= 4'd0;
    end else begin
      if (prs_act_accept) begin
        tsum_written[prs_seq_act_slot*8+:8] <= 8'd0;
        slot_batch[prs_seq_act_slot] <= prs_act_accept_batch;
      end
      if (tsum_write) begin
        tsum_written[tsum_index] <= 1'b1;
      end
    end
  end

  a_tsum_once :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      tsum_write |-> !tsum_written[tsum_index]);

  a_tsum_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      tsum_write |-> ({1'b0, tsum_index[2:0]} < slot_batch[tsum_index[3]]));

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire [3:0] count = prs_act_tokens[slot*4+:4];

      a_tokens_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= 4'd8);

      a_tsum_before_count :
      assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush) ((count != $past(
          count
      )) && (count != 4'd0)) |-> prs_act_tsum_done[slot*8+{28'd0, count}-1]);

      // The done bits above are the unit's own, so the count is also held
      // against the writes seen here.
      wire [7:0] counted = 8'((9'd1 << count) - 9'd1);

      a_count_has_sums :
      assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
          (counted & ~tsum_written[slot*8+:8]) == 8'd0);
    end
  endgenerate

endmodule

bind prs_act prs_act_chk #(
    .ADDR_W   (ADDR_W),
    .BUF_DEPTH(BUF_DEPTH),
    .JI_W     (PRS_JI_W),
    .JI_BATCH (PRS_JI_BATCH),
    .JI_K     (PRS_JI_K)
) u_prs_act_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .prs_seq_job_info      (prs_seq_job_info),
    .prs_seq_act_valid     (prs_seq_act_valid),
    .prs_act_cmd_ready     (prs_act_cmd_ready),
    .prs_seq_act_slot      (prs_seq_act_slot),
    .prs_act_ar_valid      (prs_act_ar_valid),
    .prs_seq_act_ar_ready  (prs_seq_act_ar_ready),
    .prs_act_ar_addr       (prs_act_ar_addr),
    .prs_act_ar_len        (prs_act_ar_len),
    .prs_seq_act_r_valid   (prs_seq_act_r_valid),
    .prs_seq_act_r_last    (prs_seq_act_r_last),
    .prs_act_st_valid      (prs_act_st_valid),
    .prs_act_accept        (prs_act_accept),
    .prs_act_base          (prs_act_base),
    .prs_act_tokens        (prs_act_tokens),
    .prs_tbl_free_valid    (prs_tbl_free_valid),
    .prs_tbl_free_bytes    (prs_tbl_free_bytes),
    .prs_seq_flush_req     (prs_seq_flush_req),
    .prs_seq_flush         (prs_seq_flush),
    .prs_act_idle          (prs_act_idle),
    .prs_act_tag_valid     (prs_act_tag_valid),
    .prs_act_tag_pop       (prs_act_tag_pop),
    .prs_act_tag_addr      (prs_act_tag_addr),
    .prs_act_halt          (prs_act_halt),
    .prs_act_occupancy     (prs_act_occupancy),
    .prs_act_head          (prs_act_head),
    .prs_act_quant_valid_s3(prs_act_quant_valid_s3),
    .prs_act_slot_s3       (prs_act_slot_s3),
    .prs_act_token_s3      (prs_act_token_s3),
    .prs_act_absmax_done   (prs_act_absmax_done),
    .prs_act_tsum_done     (prs_act_tsum_done),
    .tsum_write            (u_quant.tsum_write),
    .tsum_index            (u_quant.index_s12),
    .prs_act_accept_batch  (prs_act_accept_batch),
    .prs_act_q_push        (prs_act_q_push),
    .prs_act_q_room        (prs_act_q_room),
    .prs_act_buf_push      (prs_act_buf_push),
    .prs_act_buf_count     (prs_act_buf_count),
    .prs_act_wr_ptr        (prs_act_wr_ptr),
    .prs_act_wr_bytes      (prs_act_wr_bytes),
    .prs_act_wr_word       (prs_act_wr_word),
    .prs_act_wr_grant      (prs_act_wr_grant)
);
