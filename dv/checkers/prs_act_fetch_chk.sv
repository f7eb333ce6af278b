// Bound checker of the activation read issue.
module prs_act_fetch_chk (
    input wire clk,
    input wire rst_n,
    input wire prs_seq_flush,
    input wire prs_act_accept,
    input wire prs_seq_act_slot,
    input wire issue,
    input wire slot_r,
    input wire prs_act_tag_pop,
    input wire prs_act_tag_slot,
    input wire reserve,
    input wire [3:0] batch_r,
    input wire [15:0] k_r,
    input wire [16:0] job_space_r
);

  // TAGS BY SLOT
  // The pop side reads the fields it kept at a slot's command, so a slot may
  // take a new command only once the tags of its previous job have left.
  logic [4:0] open_tags[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_tags[0] <= 5'd0;
      open_tags[1] <= 5'd0;
    end else if (prs_seq_flush) begin
      open_tags[0] <= 5'd0;
      open_tags[1] <= 5'd0;
    end else begin
      open_tags[0] <= open_tags[0] + 5'(issue && !slot_r) - 5'(prs_act_tag_pop && !prs_act_tag_slot);
      open_tags[1] <= open_tags[1] + 5'(issue && slot_r) - 5'(prs_act_tag_pop && prs_act_tag_slot);
    end
  end

  a_slot_tags_gone :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_accept |-> (open_tags[prs_seq_act_slot] == 5'd0));

  a_pop_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      prs_act_tag_pop |-> (open_tags[prs_act_tag_slot] != 5'd0));

  // SCRATCHPAD SPACE
  // The registered region size must be the current job's by its reservation.
  wire [19:0] job_bytes = 20'(batch_r) * 20'(k_r);
  wire [19:0] job_region = (job_bytes + 20'd31) & ~20'd31;

  a_reserve_whole_words :
  assert property (@(posedge clk) disable iff (!rst_n || prs_seq_flush)
      reserve |-> ({3'd0, job_space_r} == job_region));

endmodule

bind prs_act_fetch prs_act_fetch_chk u_prs_act_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prs_seq_flush   (prs_seq_flush),
    .prs_act_accept  (prs_act_accept),
    .prs_seq_act_slot(prs_seq_act_slot),
    .issue           (issue),
    .slot_r          (slot_r),
    .prs_act_tag_pop (prs_act_tag_pop),
    .prs_act_tag_slot(prs_act_tag_slot),
    .reserve         (reserve),
    .batch_r         (batch_r),
    .k_r             (k_r),
    .job_space_r     (job_space_r)
);
