// Bound checker of one job slot.
module prs_seq_job_chk #(
    parameter integer JI_W = 309
) (
    input wire            clk,
    input wire            rst_n,
    input wire            flush,
    input wire            alloc,
    input wire            capture,
    input wire            load,
    input wire            release_slot,
    input wire            wf_sent,
    input wire            act_sent,
    input wire            tiled,
    input wire            commit,
    input wire            act_st_valid,
    input wire            dec_st_valid,
    input wire            dq_st_valid,
    input wire            busy,
    input wire            loaded,
    input wire            runnable,
    input wire            wf_done,
    input wire            act_done,
    input wire            act_back,
    input wire [     8:0] blocks,
    input wire [     8:0] dec_blocks,
    input wire [     8:0] committed,
    input wire [     8:0] written,
    input wire            can_commit,
    input wire            finished,
    input wire [JI_W-1:0] info
);

  // LIFETIME
  // One job per slot: a slot is taken only while free and loaded only once.
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !busy);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> (busy && !loaded));

  a_release_finished :
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> finished);

  // JOB RECORD
  // Units read a job's fields from the record for as long as the job runs, so
  // the record is written only into a slot taken and not yet loaded, and it
  // holds while the slot is loaded.
  a_capture_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> (busy && !loaded));

  a_record_holds :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |=> (!loaded || $stable(info)));

  // COMMANDS
  a_wf_once :
  assert property (@(posedge clk) disable iff (!rst_n) wf_sent |-> (runnable && !wf_done));

  a_act_once :
  assert property (@(posedge clk) disable iff (!rst_n) act_sent |-> (runnable && !act_done));

  a_tiles_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) tiled |-> act_done);

  // STATUS
  a_act_status_known :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      act_st_valid |-> (busy && act_done && !act_back));

  a_dec_status_known :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dec_st_valid |-> (busy && act_done));

  a_dq_status_known :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dq_st_valid |-> (committed != written));

  // COMMITS
  a_commit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> can_commit);

  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (committed <= dec_blocks) && (written <= committed) && (!loaded || (dec_blocks <= blocks)));

endmodule

bind prs_seq_job prs_seq_job_chk #(
    .JI_W(JI_W)
) u_prs_seq_job_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .alloc       (alloc),
    .capture     (capture),
    .load        (load),
    .release_slot(release_slot),
    .wf_sent     (wf_sent),
    .act_sent    (act_sent),
    .tiled       (tiled),
    .commit      (commit),
    .act_st_valid(act_st_valid),
    .dec_st_valid(dec_st_valid),
    .dq_st_valid (dq_st_valid),
    .busy        (busy),
    .loaded      (loaded),
    .runnable    (runnable),
    .wf_done     (wf_done),
    .act_done    (act_done),
    .act_back    (act_back),
    .blocks      (blocks),
    .dec_blocks  (dec_blocks),
    .committed   (committed),
    .written     (written),
    .can_commit  (can_commit),
    .finished    (finished),
    .info        (info)
);
