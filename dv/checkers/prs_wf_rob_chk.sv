// Bound checker of the weight fetch reorder buffer.
module prs_wf_rob_chk #(
    parameter integer ENTRY_W     = 9,
    parameter integer SLOTS       = 32,
    parameter integer FLIGHT      = 16,
    parameter integer BURST_BEATS = 16,
    parameter integer SLOT_W      = 5,
    parameter integer BEAT_W      = 4,
    parameter integer FLIGHT_W    = 5,
    parameter integer SKID_DEPTH  = 2
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       alloc,
    input wire [         SLOT_W-1:0] alloc_slot,
    input wire [          SLOTS-1:0] slot_busy,
    input wire [          SLOTS-1:0] slot_pend,
    input wire [       FLIGHT_W-1:0] flight,
    input wire                       flight_full,
    input wire                       beat_ready,
    input wire                       r_valid_s1,
    input wire [         SLOT_W-1:0] r_slot_s1,
    input wire [         BEAT_W-1:0] r_beat_s1,
    input wire                       drain_go,
    input wire                       drain_room,
    input wire [  SLOT_W+BEAT_W-1:0] drain_entry,
    input wire [                1:0] bank_write,
    input wire [2*(ENTRY_W - 1)-1:0] bank_waddr,
    input wire [                1:0] skid_push,
    input wire [                1:0] skid_pop,
    input wire [   2*SKID_DEPTH-1:0] skid_held,
    input wire [   2*SKID_DEPTH-1:0] skid_read_sel,
    input wire [   2*SKID_DEPTH-1:0] skid_write_sel
);

  localparam [FLIGHT_W-1:0] FLIGHT_MAX = FLIGHT[FLIGHT_W-1:0];

  // WRITTEN BEATS
  // The design derives a beat's presence in its bank from the arrival counts,
  // s2 and the skids. This map records it directly: set by the bank write,
  // cleared by the drain read.
  reg [SLOTS*BURST_BEATS-1:0] written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= {SLOTS * BURST_BEATS{1'b0}};
    end else if (flush) begin
      written <= {SLOTS * BURST_BEATS{1'b0}};
    end else begin
      if (bank_write[0]) begin
        written[{bank_waddr[0+:ENTRY_W-1], 1'b0}] <= 1'b1;
      end
      if (bank_write[1]) begin
        written[{bank_waddr[ENTRY_W-1+:ENTRY_W-1], 1'b1}] <= 1'b1;
      end
      if (drain_go) begin
        written[drain_entry] <= 1'b0;
      end
    end
  end

  // SKID POINTERS
  wire [1:0] skid_full = {&skid_held[SKID_DEPTH+:SKID_DEPTH], &skid_held[0+:SKID_DEPTH]};
  wire [1:0] skid_empty = {~|skid_held[SKID_DEPTH+:SKID_DEPTH], ~|skid_held[0+:SKID_DEPTH]};
  wire [1:0] skid_head_held = {
    |(skid_held[SKID_DEPTH+:SKID_DEPTH] & skid_read_sel[SKID_DEPTH+:SKID_DEPTH]),
    |(skid_held[0+:SKID_DEPTH] & skid_read_sel[0+:SKID_DEPTH])
  };
  wire [1:0] skid_tail_held = {
    |(skid_held[SKID_DEPTH+:SKID_DEPTH] & skid_write_sel[SKID_DEPTH+:SKID_DEPTH]),
    |(skid_held[0+:SKID_DEPTH] & skid_write_sel[0+:SKID_DEPTH])
  };

  wire [1:0] skid_same_sel = {
    skid_read_sel[SKID_DEPTH+:SKID_DEPTH] == skid_write_sel[SKID_DEPTH+:SKID_DEPTH],
    skid_read_sel[0+:SKID_DEPTH] == skid_write_sel[0+:SKID_DEPTH]
  };

  wire skid_onehot = $onehot(
      skid_read_sel[0+:SKID_DEPTH]
  ) && $onehot(
      skid_read_sel[SKID_DEPTH+:SKID_DEPTH]
  ) && $onehot(
      skid_write_sel[0+:SKID_DEPTH]
  ) && $onehot(
      skid_write_sel[SKID_DEPTH+:SKID_DEPTH]
  );

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  a_ready_is_written :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ready == written[drain_entry]);

  a_write_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bank_write[0] || !written[{bank_waddr[0+:ENTRY_W-1], 1'b0}])
      && (!bank_write[1] || !written[{bank_waddr[ENTRY_W-1+:ENTRY_W-1], 1'b1}]));

  // SLOT OWNERSHIP
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !slot_busy[alloc_slot]);

  a_pend_implies_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_pend & ~slot_busy) == {SLOTS{1'b0}});

  a_r_into_pending_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_s1 |-> slot_busy[r_slot_s1] && slot_pend[r_slot_s1]
      && !written[{r_slot_s1, r_beat_s1}]);

  a_ready_implies_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_go |-> slot_busy[drain_entry[ENTRY_W-1:BEAT_W]] && written[drain_entry]);

  a_flush_frees_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> (slot_busy == {SLOTS{1'b0}}) && (written == {SLOTS * BURST_BEATS{1'b0}}));

  // BURSTS IN FLIGHT
  // Slots outnumber the bursts the port may hold, so the count alone limits
  // the bursts in flight.
  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      {{(32 - FLIGHT_W) {1'b0}}, flight} == $countones(
      slot_pend
  ));

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flight <= FLIGHT_MAX) && (flight_full == (flight == FLIGHT_MAX)));

  a_no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !flight_full);

  // SINGLE-PORT BANKS
  // A beat pushed into a full skid needs the head to leave in the same cycle.
  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_push & ~skid_pop & skid_full) == 2'b00);

  a_skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (skid_pop & skid_empty) == 2'b00);

  // The held entries run from the read pointer up to the write pointer.
  a_skid_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((skid_empty | skid_head_held) == 2'b11) && ((skid_full | ~skid_tail_held) == 2'b11)
      && ((skid_empty | skid_full) == skid_same_sel));

  a_skid_pointers_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) skid_onehot);

  a_no_read_on_written_bank :
  assert property (@(posedge clk) disable iff (!rst_n) drain_go |-> !bank_write[drain_entry[0]]);

  // OUTPUT CREDIT
  a_drain_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_go |-> drain_room);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_wf_rob prs_wf_rob_chk #(
    .ENTRY_W    (ENTRY_W),
    .SLOTS      (SLOTS),
    .FLIGHT     (FLIGHT),
    .BURST_BEATS(BURST_BEATS),
    .SLOT_W     (SLOT_W),
    .BEAT_W     (BEAT_W),
    .FLIGHT_W   (FLIGHT_W),
    .SKID_DEPTH (SKID_DEPTH)
) u_prs_wf_rob_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (prs_wf_flush),
    .alloc         (prs_wf_alloc),
    .alloc_slot    (prs_wf_alloc_slot),
    .slot_busy     (prs_wf_slot_busy),
    .slot_pend     (prs_wf_slot_pend),
    .flight        (prs_wf_flight),
    .flight_full   (prs_wf_flight_full),
    .beat_ready    (prs_wf_beat_ready),
    .r_valid_s1    (prs_wf_r_valid_s1),
    .r_slot_s1     (prs_wf_r_slot_s1),
    .r_beat_s1     (prs_wf_r_beat_s1),
    .drain_go      (prs_wf_drain_go),
    .drain_room    (prs_wf_drain_room),
    .drain_entry   (prs_wf_drain_entry),
    .bank_write    (prs_wf_bank_write),
    .bank_waddr    ({prs_wf_bank_waddr[1], prs_wf_bank_waddr[0]}),
    .skid_push     ({g_bank[1].push, g_bank[0].push}),
    .skid_pop      ({g_bank[1].pop, g_bank[0].pop}),
    .skid_held     ({g_bank[1].skid_held, g_bank[0].skid_held}),
    .skid_read_sel ({g_bank[1].skid_read_sel, g_bank[0].skid_read_sel}),
    .skid_write_sel({g_bank[1].skid_write_sel, g_bank[0].skid_write_sel})
);
