// Correction entries of build R: queue, claims at entry and release to the accumulate stage.
module prs_lut_cv #(
    parameter integer ACC_W = 40,  // entry bits per lane third at the port
    parameter integer SUM_W = 35,  // entry bits per lane third kept
    parameter integer DEPTH = 8,
    parameter integer CNT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               prs_seq_flush,
    // entries from the correction unit
    input  wire               prs_cor_cv_valid,
    output wire               prs_lut_cv_ready,
    input  wire [3*ACC_W-1:0] prs_cor_cv_data,
    // claims at lane row entry
    output wire               prs_lut_cv_ok,
    input  wire               prs_lut_cv_take,
    // entry of the lane row at s5, zero for a lane row that took none
    output reg  [3*SUM_W-1:0] prs_lut_cv_s5
);

  localparam integer ENTRY_W = 3 * SUM_W;
  // The entry is registered into s5, where the array control meets the
  // accumulate stage, so it is read four cycles after entry.
  localparam integer POP_AT = 4;

  // KEPT BITS
  // Every entry fits SUM_W bits, so the sign copies above them are not
  // stored. The bound checker asserts the fit on each push.
  wire [ENTRY_W-1:0] push_data;

  genvar third;
  generate
    for (third = 0; third < 3; third = third + 1) begin : g_third
      assign push_data[third*SUM_W+:SUM_W] = prs_cor_cv_data[third*ACC_W+:SUM_W];

      /* verilator lint_off UNUSEDSIGNAL */  // sign copies
      wire unused_top = |prs_cor_cv_data[third*ACC_W+SUM_W+:ACC_W-SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // QUEUE
  // A lane row claims its entry at entry and reads it POP_AT cycles later, so
  // the queue holds the claimed entries of the lane rows in flight as well as
  // the ones still free. Eight entries keep one lane row a cycle.
  wire               push = prs_cor_cv_valid && prs_lut_cv_ready;
  wire [ENTRY_W-1:0] queue_data;
  wire [  CNT_W-1:0] queue_count;
  reg  [   POP_AT:1] claim_q;  // bit k: a claim made k cycles ago
  wire               pop = claim_q[POP_AT];

  assign prs_lut_cv_ready = (queue_count != DEPTH[CNT_W-1:0]);

  // Pops follow the claims, so the valid output has no reader here.
  /* verilator lint_off PINCONNECTEMPTY */
  prs_gated_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (DEPTH),
      .COUNT_W(CNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .valid    (),
      .count    (queue_count),
      .head     (queue_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CLAIMS
  reg [CNT_W-1:0] free_count;  // entries in the queue and not claimed

  assign prs_lut_cv_ok = (free_count != {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= {CNT_W{1'b0}};
      claim_q    <= {POP_AT{1'b0}};
    end else if (prs_seq_flush) begin
      free_count <= {CNT_W{1'b0}};
      claim_q    <= {POP_AT{1'b0}};
    end else begin
      free_count <= free_count + {{(CNT_W - 1) {1'b0}}, push}
          - {{(CNT_W - 1) {1'b0}}, prs_lut_cv_take};
      claim_q <= {claim_q[POP_AT-1:1], prs_lut_cv_take};
    end
  end

  // READ
  always @(posedge clk) begin
    prs_lut_cv_s5 <= pop ? queue_data : {ENTRY_W{1'b0}};
  end

endmodule
