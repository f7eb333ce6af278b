// Bound checker of the sequencer unit streams, commits and flush.
module prs_seq_chk #(
    parameter integer TC_W = 102
) (
    input wire            clk,
    input wire            rst_n,
    input wire            prs_seq_wf_valid,
    input wire            prs_wf_cmd_ready,
    input wire            prs_seq_wf_slot,
    input wire            prs_seq_act_valid,
    input wire            prs_act_cmd_ready,
    input wire            prs_seq_act_slot,
    input wire [     4:0] tc_valid,
    input wire [     4:0] tc_ready,
    input wire [TC_W-1:0] tc_dec,
    input wire [TC_W-1:0] tc_tbl,
    input wire [TC_W-1:0] tc_lut,
    input wire [TC_W-1:0] tc_dq,
    input wire [TC_W-1:0] tc_cor,
    input wire            prs_seq_commit,
    input wire            prs_seq_flush_req,
    input wire            prs_seq_flush,
    input wire            prs_dq_st_valid,
    input wire            prs_wf_idle,
    input wire            prs_act_idle,
    input wire            prs_dq_idle,
    input wire            fetch_idle,
    input wire            fetch_desc_valid,
    input wire            check_valid_s1,
    input wire            tile_push,
    input wire            tile_push_slot,
    input wire [     1:0] slot_act_done,
    input wire [     1:0] slot_commit,
    input wire [     1:0] slot_err_valid,
    input wire            oldest
);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !(prs_seq_wf_valid || prs_seq_act_valid || (|tc_valid) || prs_seq_commit || prs_seq_flush_req ||
        prs_seq_flush));

  // COMMAND STREAMS
  a_wf_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_seq_wf_valid && !prs_wf_cmd_ready) |=> (prs_seq_wf_valid && $stable(
      prs_seq_wf_slot
  )));

  a_act_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (prs_seq_act_valid && !prs_act_cmd_ready) |=> (prs_seq_act_valid && $stable(
      prs_seq_act_slot
  )));

  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (tc_valid[0] && !tc_ready[0]) |=> (tc_valid[0] && $stable(
      tc_dec
  )));

  a_tbl_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (tc_valid[1] && !tc_ready[1]) |=> (tc_valid[1] && $stable(
      tc_tbl
  )));

  a_lut_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (tc_valid[2] && !tc_ready[2]) |=> (tc_valid[2] && $stable(
      tc_lut
  )));

  a_dq_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (tc_valid[3] && !tc_ready[3]) |=> (tc_valid[3] && $stable(
      tc_dq
  )));

  a_cor_held :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      (tc_valid[4] && !tc_ready[4]) |=> (tc_valid[4] && $stable(
      tc_cor
  )));

  // No tile of a job enters the queues before the activation unit took the
  // job's command.
  a_tile_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) tile_push |-> slot_act_done[tile_push_slot]);

  // COMMITS
  // One row block writes at a time: a commit waits for the previous block's
  // write status.
  reg writing;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing <= 1'b0;
    end else if (prs_seq_flush) begin
      writing <= 1'b0;
    end else if (prs_seq_commit) begin
      writing <= 1'b1;
    end else if (prs_dq_st_valid) begin
      writing <= 1'b0;
    end
  end

  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_commit |-> !writing && !prs_seq_flush_req);

  // A job behind the oldest one commits nothing once the oldest holds an error.
  a_commit_behind_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_commit[!oldest] |-> !slot_err_valid[oldest]);

  a_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n) prs_dq_st_valid |-> writing);

  // FLUSH
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_flush |=> !prs_seq_flush);

  a_flush_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_flush |-> prs_seq_flush_req);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_flush |-> $past(
      prs_wf_idle && prs_act_idle && prs_dq_idle && !writing
  ));

  // The ring fetch has no flush input, so a flush must find it idle. Then no
  // descriptor is in the check either, and the flush terms of the check's
  // valid flops never act.
  a_flush_fetch_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prs_seq_flush |-> fetch_idle);

  a_flush_no_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_seq_flush |-> !fetch_desc_valid && !check_valid_s1);

endmodule

bind prs_seq prs_seq_chk #(
    .TC_W(PRS_TC_W)
) u_prs_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .prs_seq_wf_valid(prs_seq_wf_valid),
    .prs_wf_cmd_ready(prs_wf_cmd_ready),
    .prs_seq_wf_slot(prs_seq_wf_slot),
    .prs_seq_act_valid(prs_seq_act_valid),
    .prs_act_cmd_ready(prs_act_cmd_ready),
    .prs_seq_act_slot(prs_seq_act_slot),
    .tc_valid({
      prs_seq_tc_cor_valid,
      prs_seq_tc_dq_valid,
      prs_seq_tc_lut_valid,
      prs_seq_tc_tbl_valid,
      prs_seq_tc_dec_valid
    }),
    .tc_ready({
      prs_cor_tc_ready, prs_dq_tc_ready, prs_lut_tc_ready, prs_tbl_tc_ready, prs_dec_tc_ready
    }),
    .tc_dec(prs_seq_tc_dec),
    .tc_tbl(prs_seq_tc_tbl),
    .tc_lut(prs_seq_tc_lut),
    .tc_dq(prs_seq_tc_dq),
    .tc_cor(prs_seq_tc_cor),
    .prs_seq_commit(prs_seq_commit),
    .prs_seq_flush_req(prs_seq_flush_req),
    .prs_seq_flush(prs_seq_flush),
    .prs_dq_st_valid(prs_dq_st_valid),
    .prs_wf_idle(prs_wf_idle),
    .prs_act_idle(prs_act_idle),
    .prs_dq_idle(prs_dq_idle),
    .fetch_idle(fetch_idle),
    .fetch_desc_valid(fetch_desc_valid),
    .check_valid_s1(u_check.valid_s1),
    .tile_push(u_tiler.push),
    .tile_push_slot(u_tiler.tile_out[0]),
    .slot_act_done(slot_act_done),
    .slot_commit(slot_commit),
    .slot_err_valid(slot_err_valid),
    .oldest(oldest)
);
