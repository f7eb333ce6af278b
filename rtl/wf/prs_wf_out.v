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
    output reg               prs_wf_valid,
    input  wire              prs_dec_wf_ready,
    output wire [DATA_W-1:0] prs_wf_data,
    output wire [       1:0] prs_wf_resp,
    output wire              prs_wf_last,
    output wire              prs_wf_slot
);

  localparam integer BEAT_PAYLOAD_W = DATA_W + 4;
  localparam integer DEPTH = 3;
  localparam integer COUNT_W = 2;

  // QUEUE STATE
  // The pointers are one-hot, so the head is an AND-OR of the entries.
  reg [DEPTH-1:0] prs_wf_write_sel;
  reg [DEPTH-1:0] prs_wf_read_sel;
  reg [COUNT_W-1:0] prs_wf_count;

  wire prs_wf_push = prs_wf_rd_valid_s2;
  wire prs_wf_pop = prs_wf_valid && prs_dec_wf_ready;
  wire [     COUNT_W-1:0] prs_wf_count_d = prs_wf_count + {{(COUNT_W - 1) {1'b0}}, prs_wf_push}
      - {{(COUNT_W - 1) {1'b0}}, prs_wf_pop};
  wire [BEAT_PAYLOAD_W-1:0] prs_wf_rd_payload_s2 = {
    prs_wf_rd_job_s2, prs_wf_rd_last_s2, prs_wf_rd_resp_s2, prs_wf_rd_data_s2
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_write_sel <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      prs_wf_read_sel  <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      prs_wf_count     <= {COUNT_W{1'b0}};
      prs_wf_valid     <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_write_sel <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      prs_wf_read_sel  <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      prs_wf_count     <= {COUNT_W{1'b0}};
      prs_wf_valid     <= 1'b0;
    end else begin
      if (prs_wf_push) begin
        prs_wf_write_sel <= {prs_wf_write_sel[DEPTH-2:0], prs_wf_write_sel[DEPTH-1]};
      end
      if (prs_wf_pop) begin
        prs_wf_read_sel <= {prs_wf_read_sel[DEPTH-2:0], prs_wf_read_sel[DEPTH-1]};
      end
      prs_wf_count <= prs_wf_count_d;
      prs_wf_valid <= (prs_wf_count_d != {COUNT_W{1'b0}});
    end
  end

  // DRAIN CREDIT
  // Counts only registered state, so the consumer ready never reaches the
  // reorder buffer RAMs in the same cycle. A beat read from the banks always
  // finds a free entry.
  wire [COUNT_W:0] prs_wf_held = {1'b0, prs_wf_count} + {{COUNT_W{1'b0}}, prs_wf_rd_valid_s2};
  assign prs_wf_drain_room = (prs_wf_held < DEPTH[COUNT_W:0]);

  // ENTRIES
  // Each entry loads whole on its own gated clock, so its flops need no
  // enable mux.
  reg [BEAT_PAYLOAD_W-1:0] prs_wf_head;
  wire [DEPTH*BEAT_PAYLOAD_W-1:0] prs_wf_entries;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire load = prs_wf_push && prs_wf_write_sel[entry];
      reg [BEAT_PAYLOAD_W-1:0] held_beat;

`ifdef PRS_WF_FORMAL
      // The proof has a single clock, so it sees the gated entry as a flop
      // with an enable.
      always @(posedge clk) begin
        if (load) begin
          held_beat <= prs_wf_rd_payload_s2;
        end
      end
`else
      wire gclk;

      prs_clk_gate u_gate (
          .clk (clk),
          .en  (load),
          .gclk(gclk)
      );

      always @(posedge gclk) begin
        held_beat <= prs_wf_rd_payload_s2;
      end
`endif

      assign prs_wf_entries[entry*BEAT_PAYLOAD_W+:BEAT_PAYLOAD_W] = held_beat;
    end
  endgenerate

  // HEAD
  integer index;

  always @(*) begin
    prs_wf_head = {BEAT_PAYLOAD_W{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      prs_wf_head = prs_wf_head | (prs_wf_entries[index*BEAT_PAYLOAD_W+:BEAT_PAYLOAD_W]
          & {BEAT_PAYLOAD_W{prs_wf_read_sel[index]}});
    end
  end

  assign {prs_wf_slot, prs_wf_last, prs_wf_resp, prs_wf_data} = prs_wf_head;

endmodule
