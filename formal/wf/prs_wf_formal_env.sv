// Read responder and two tagged beats for the weight fetch proofs.
module prs_wf_formal_env #(
    parameter integer SLOTS       = 4,
    parameter integer BURST_BEATS = 2,
    parameter integer IDS         = 2,
    parameter integer BEAT_W      = 1,
    parameter integer ID_W        = 1
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // PORT
    input  wire              ar_fire,
    input  wire [  ID_W-1:0] ar_index,
    input  wire [BEAT_W-1:0] ar_last,   // beats in the burst minus one
    input  wire              r_fire,
    input  wire [       1:0] rid,
    input  wire              r_err,
    output wire              r_known,
    output wire              rlast,
    output wire [       1:0] r_symbol,

    // BEAT STREAM
    input wire       out_fire,
    input wire [1:0] out_data,
    input wire [1:0] out_resp,

    // TAG CHOICE
    input wire              first_pick,
    input wire [BEAT_W-1:0] first_pick_beat,
    input wire              second_pick,
    input wire [BEAT_W-1:0] second_pick_beat
);

  localparam integer LAPS = SLOTS / IDS;
  localparam integer LAP_W = $clog2(LAPS);
  localparam integer SLOT_W = LAP_W + ID_W;
  localparam integer QCOUNT_W = LAP_W + 1;
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_REQUESTED = 2'd1;
  localparam [1:0] TAG_ACCEPTED = 2'd2;
  localparam [1:0] TAG_LEFT = 2'd3;

  // RESPONDER
  // Each ID returns its bursts in order, with beats of different IDs mixed
  // freely. The queues hold the burst lengths the port was asked for, and a
  // burst's label is its place in its ID's order, counted modulo the laps.
  reg  [SLOTS*BEAT_W-1:0] q_len;  // by label {lap, ID}
  reg  [   IDS*LAP_W-1:0] q_head;
  reg  [IDS*QCOUNT_W-1:0] q_count;
  reg  [  IDS*BEAT_W-1:0] r_beat;

  wire [        ID_W-1:0] r_index = rid[ID_W-1:0];
  wire [       LAP_W-1:0] r_head = q_head[r_index*LAP_W+:LAP_W];
  wire [    QCOUNT_W-1:0] r_count = q_count[r_index*QCOUNT_W+:QCOUNT_W];
  wire [      BEAT_W-1:0] r_place = r_beat[r_index*BEAT_W+:BEAT_W];
  wire [      SLOT_W-1:0] r_label = {r_head, r_index};
  wire                    r_end = (r_place == q_len[r_label*BEAT_W+:BEAT_W]);
  wire [       LAP_W-1:0] ar_head = q_head[ar_index*LAP_W+:LAP_W];
  wire [    QCOUNT_W-1:0] ar_count = q_count[ar_index*QCOUNT_W+:QCOUNT_W];
  wire [       LAP_W-1:0] ar_tail = ar_head + ar_count[LAP_W-1:0];
  wire [      SLOT_W-1:0] ar_label = {ar_tail, ar_index};

  assign r_known = (rid < IDS) && (r_count != {QCOUNT_W{1'b0}});
  assign rlast   = r_known && r_end;

  // TAGGED BEATS
  // At arbitrary read requests two beats are tagged, the first (data 1) no
  // later in request order than the second (data 2). Every other beat
  // carries 0, so the decoder must see each tagged beat once, after it was
  // accepted, and the first before the second.
  reg [1:0] first_state;
  reg [SLOT_W-1:0] first_label;
  reg [BEAT_W-1:0] first_beat;
  reg first_err;
  reg [1:0] second_state;
  reg [SLOT_W-1:0] second_label;
  reg [BEAT_W-1:0] second_beat;
  reg second_err;
  reg second_reused;
  reg [SLOT_W:0] bursts;  // saturates, for the cover only

  wire first_now = (first_state == TAG_NONE) && ar_fire && first_pick
      && (first_pick_beat <= ar_last);
  wire second_now = (second_state == TAG_NONE) && ar_fire && second_pick
      && (second_pick_beat <= ar_last)
      && (first_now ? (second_pick_beat > first_pick_beat) : (first_state != TAG_NONE));
  wire r_first = (first_state == TAG_REQUESTED) && (r_label == first_label)
      && (r_place == first_beat);
  wire r_second = (second_state == TAG_REQUESTED) && (r_label == second_label)
      && (r_place == second_beat);
  wire out_first = out_fire && (out_data == 2'd1);
  wire out_second = out_fire && (out_data == 2'd2);

  assign r_symbol = {r_second, r_first};

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_head <= {IDS * LAP_W{1'b0}};
      q_count <= {IDS * QCOUNT_W{1'b0}};
      r_beat <= {IDS * BEAT_W{1'b0}};
      first_state <= TAG_NONE;
      second_state <= TAG_NONE;
      bursts <= {(SLOT_W + 1) {1'b0}};
    end else if (flush) begin
      q_head <= {IDS * LAP_W{1'b0}};
      q_count <= {IDS * QCOUNT_W{1'b0}};
      r_beat <= {IDS * BEAT_W{1'b0}};
      first_state <= TAG_NONE;
      second_state <= TAG_NONE;
      bursts <= {(SLOT_W + 1) {1'b0}};
    end else begin
      // Port queues
      if (ar_fire) begin
        q_len[ar_label*BEAT_W+:BEAT_W] <= ar_last;
        bursts <= bursts + {{SLOT_W{1'b0}}, bursts != {(SLOT_W + 1) {1'b1}}};
      end
      if (r_fire) begin
        if (rlast) begin
          r_beat[r_index*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
          q_head[r_index*LAP_W+:LAP_W]   <= r_head + 1'b1;
        end else begin
          r_beat[r_index*BEAT_W+:BEAT_W] <= r_place + 1'b1;
        end
      end
      for (i = 0; i < IDS; i = i + 1) begin
        q_count[i*QCOUNT_W+:QCOUNT_W] <= q_count[i*QCOUNT_W+:QCOUNT_W]
            + {{LAP_W{1'b0}}, ar_fire && (ar_index == i)}
            - {{LAP_W{1'b0}}, r_fire && rlast && (r_index == i)};
      end

      // First tag
      if (first_now) begin
        first_state <= TAG_REQUESTED;
        first_label <= ar_label;
        first_beat  <= first_pick_beat;
      end else if (r_fire && r_first) begin
        first_state <= TAG_ACCEPTED;
        first_err   <= r_err;
      end else if (out_first) begin
        first_state <= TAG_LEFT;
      end

      // Second tag
      if (second_now) begin
        second_state  <= TAG_REQUESTED;
        second_label  <= ar_label;
        second_beat   <= second_pick_beat;
        second_reused <= (bursts >= SLOTS);
      end else if (r_fire && r_second) begin
        second_state <= TAG_ACCEPTED;
        second_err   <= r_err;
      end else if (out_second) begin
        second_state <= TAG_LEFT;
      end
    end
  end

  wire checked = rst_n && !flush;

  // NOTHING LOST, DUPLICATED OR REORDERED
  a_first_once :
  assert property (@(posedge clk) !(checked && out_first) || (first_state == TAG_ACCEPTED));

  a_second_once :
  assert property (@(posedge clk) !(checked && out_second) || (second_state == TAG_ACCEPTED));

  a_request_order :
  assert property (@(posedge clk) !(checked && out_second) || (first_state == TAG_LEFT));

  a_no_mixed_beat :
  assert property (@(posedge clk) !(checked && out_fire) || (out_data != 2'd3));

  a_error_with_beat :
  assert property (@(posedge clk)
      !(checked && (out_first || out_second))
      || (out_resp == {out_first ? first_err : second_err, 1'b0}));

  // SLOT REUSE
  // The second tagged beat leaves from a slot that held an earlier burst.
  // The wider sizes leave this cover out, because it lies too deep there.
`ifndef PRS_WF_NO_REUSE_COVER
  c_reused_slot_drained :
  cover property (@(posedge clk) checked && out_second && second_reused);
`endif

  // HIGHEST ID AND BEAT
  // The second tagged beat is the last beat of a full burst on the highest ID.
  c_last_entry_drained :
  cover property (@(posedge clk)
      checked && out_second && (second_label[ID_W-1:0] == IDS - 1)
      && (second_beat == BURST_BEATS - 1));

endmodule
