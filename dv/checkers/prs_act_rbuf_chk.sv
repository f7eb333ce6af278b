// Bound checker of the activation beat buffer with 24 lanes.
module prs_act_rbuf_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       push_valid,
    input wire       prs_act_accept,
    input wire       job_in_ready,
    input wire       job_valid,
    input wire       pop,
    input wire       read,
    input wire       read_bank,
    input wire       issue,
    input wire       half_end,
    input wire       bank,
    input wire [1:0] loaded,
    input wire [8:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 9'd256);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) push_valid |-> (count < 9'd256));

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) prs_act_accept |-> job_in_ready);

  // A beat is only read and used while it is in the buffer and its job is known.
  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n || clear) read |-> (count != 9'd0));

  a_loaded_stored :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (loaded != 2'b00) |-> (count != 9'd0));

  // A bank's kept half is replaced only once its last group has gone.
  a_read_replaces_used :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      read |-> (!loaded[read_bank] || (issue && half_end && (bank == read_bank))));

  a_pop_stored :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> (count != 9'd0));

  a_beat_has_job :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (count != 9'd0) |-> job_valid);

endmodule

bind prs_act_rbuf prs_act_rbuf_chk u_prs_act_rbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .push_valid    (push_valid),
    .prs_act_accept(prs_act_accept),
    .job_in_ready  (job_in_ready),
    .job_valid     (job_valid),
    .pop           (pop),
    .read          (read),
    .read_bank     (read_bank),
    .issue         (issue),
    .half_end      (half_end),
    .bank          (bank),
    .loaded        (loaded),
    .count         (count)
);
