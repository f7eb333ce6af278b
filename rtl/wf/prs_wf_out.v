// Weight fetch output queue with a registered beat stream.
module prs_wf_out #(
    parameter integer DATA_W = 512
) (
    input wire clk,
    input wire rst_n,
    input wire prs_wf_flush,

    // READ DATA
    input  wire              prs_wf_rd_valid_s2,
    input  wire [DATA_W-1:0] prs_wf_rd_data_s2,
    input  wire [       1:0] prs_wf_rd_resp_s2,
    input  wire              prs_wf_rd_last_s2,
    input  wire              prs_wf_rd_job_s2,
    output wire              prs_wf_drain_room,

    // BEAT STREAM
    output reg               prs_wf_valid,
    input  wire              prs_dec_wf_ready,
    output reg  [DATA_W-1:0] prs_wf_data,
    output reg  [       1:0] prs_wf_resp,
    output reg               prs_wf_last,
    output reg               prs_wf_slot
);

  localparam integer BEAT_PAYLOAD_W = DATA_W + 4;
  localparam integer QUEUE_DEPTH = 2;
  localparam integer QUEUE_CNT_W = 2;
  localparam integer CAPACITY = QUEUE_DEPTH + 1;  // queue and output register

  // HOLD QUEUE
  wire prs_wf_pop = prs_wf_valid && prs_dec_wf_ready;
  wire prs_wf_out_free = !prs_wf_valid || prs_wf_pop;
  wire prs_wf_queue_valid;
  // The drain credit keeps the queue from overflowing (see the checker).
  /* verilator lint_off UNUSEDSIGNAL */
  wire prs_wf_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_queue_head;
  wire [QUEUE_CNT_W-1:0] prs_wf_queue_count;
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_rd_payload_s2 = {
    prs_wf_rd_job_s2, prs_wf_rd_last_s2, prs_wf_rd_resp_s2, prs_wf_rd_data_s2
  };

  // A read beat bypasses the queue only when the queue is empty, to keep order.
  wire prs_wf_queue_push = prs_wf_rd_valid_s2 && (prs_wf_queue_valid || !prs_wf_out_free);
  wire prs_wf_queue_pop = prs_wf_queue_valid && prs_wf_out_free;

  prs_fifo #(
      .WIDTH(BEAT_PAYLOAD_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_wf_flush),
      .in_valid (prs_wf_queue_push),
      .in_ready (prs_wf_queue_ready),
      .in_data  (prs_wf_rd_payload_s2),
      .out_valid(prs_wf_queue_valid),
      .out_ready(prs_wf_queue_pop),
      .out_data (prs_wf_queue_head),
      .count    (prs_wf_queue_count)
  );

  // DRAIN CREDIT
  // Counts only registered state, so the consumer ready never reaches the
  // reorder buffer RAMs in the same cycle.
  wire [2:0] prs_wf_held = {2'b00, prs_wf_valid} + {1'b0, prs_wf_queue_count}
      + {2'b00, prs_wf_rd_valid_s2};
  assign prs_wf_drain_room = (prs_wf_held < CAPACITY[2:0]);

  // OUTPUT REGISTER
  wire prs_wf_load = prs_wf_queue_valid || prs_wf_rd_valid_s2;
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_load_payload = prs_wf_queue_valid ? prs_wf_queue_head
      : prs_wf_rd_payload_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_valid <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_valid <= 1'b0;
    end else if (prs_wf_out_free) begin
      prs_wf_valid <= prs_wf_load;
    end
  end

  always @(posedge clk) begin
    if (prs_wf_out_free && prs_wf_load) begin
      {prs_wf_slot, prs_wf_last, prs_wf_resp, prs_wf_data} <= prs_wf_load_payload;
    end
  end

endmodule
