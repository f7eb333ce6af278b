// Weight fetch output queue, read through to the beat stream.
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
    output wire              prs_wf_valid,
    input  wire              prs_dec_wf_ready,
    output wire [DATA_W-1:0] prs_wf_data,
    output wire [       1:0] prs_wf_resp,
    output wire              prs_wf_last,
    output wire              prs_wf_slot
);

  localparam integer BEAT_PAYLOAD_W = DATA_W + 4;
  localparam integer DEPTH = 3;
  localparam integer COUNT_W = 2;

  // QUEUE
  wire prs_wf_push = prs_wf_rd_valid_s2;
  wire prs_wf_pop = prs_wf_valid && prs_dec_wf_ready;
  wire [COUNT_W-1:0] prs_wf_count;
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_head;
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_rd_payload_s2 = {
    prs_wf_rd_job_s2, prs_wf_rd_last_s2, prs_wf_rd_resp_s2, prs_wf_rd_data_s2
  };

  // The bank read data is valid only in s2, so every beat is pushed in s2.
  prs_gated_fifo #(
      .WIDTH  (BEAT_PAYLOAD_W),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W),
      .PRELOAD(0)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_wf_flush),
      .push     (prs_wf_push),
      .push_data(prs_wf_rd_payload_s2),
      .pop      (prs_wf_pop),
      .valid    (prs_wf_valid),
      .count    (prs_wf_count),
      .head     (prs_wf_head)
  );

  // DRAIN CREDIT
  // Counts only registered state, so the consumer ready never reaches the
  // reorder buffer RAMs in the same cycle. A beat read from the banks always
  // finds a free entry.
  wire [COUNT_W:0] prs_wf_held = {1'b0, prs_wf_count} + {{COUNT_W{1'b0}}, prs_wf_rd_valid_s2};
  assign prs_wf_drain_room = (prs_wf_held < DEPTH[COUNT_W:0]);

  assign {prs_wf_slot, prs_wf_last, prs_wf_resp, prs_wf_data} = prs_wf_head;

endmodule
