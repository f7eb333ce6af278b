// Weight fetch job intake and read burst issue.
module prs_wf_issue #(
    parameter integer ADDR_W      = 40,
    parameter integer LEN_W       = 32,
    parameter integer SLOTS       = 32,
    parameter integer BURST_BEATS = 16,
    parameter integer SLOT_W      = 5,
    parameter integer BEAT_W      = 4,
    parameter integer ID_W        = 2
) (
    input wire clk,
    input wire rst_n,
    input wire prs_wf_flush,
    input wire prs_wf_flush_req,
    input wire prs_wf_r_ready,

    // JOB COMMANDS
    input  wire                prs_wf_cmd_valid,
    output wire                prs_wf_cmd_ready,
    input  wire                prs_wf_cmd_slot,
    input  wire [2*ADDR_W-1:0] prs_wf_job_addr,   // W_ADDR of job slots 0 and 1
    input  wire [ 2*LEN_W-1:0] prs_wf_job_len,    // W_LEN of job slots 0 and 1

    // REORDER SLOTS
    input  wire [ SLOTS-1:0] prs_wf_slot_busy,
    input  wire              prs_wf_flight_full,
    output wire              prs_wf_alloc,
    output wire [SLOT_W-1:0] prs_wf_alloc_slot,
    output wire [BEAT_W-1:0] prs_wf_alloc_len,
    output wire              prs_wf_alloc_job,
    output wire              prs_wf_alloc_final,

    // READ ADDRESS
    output reg  [  ID_W-1:0] prs_wf_ar_id,
    output reg  [ADDR_W-1:0] prs_wf_ar_addr,
    output reg  [BEAT_W-1:0] prs_wf_ar_len,
    output reg               prs_wf_ar_valid,
    input  wire              prs_wf_ar_ready
);

  localparam integer BYTE_W = 6;  // 64-byte beats
  localparam integer BEATS_LEFT_W = LEN_W - BYTE_W;
  localparam integer BOUNDARY_W = BYTE_W + BEAT_W;
  localparam integer ROOM_W = BEAT_W + 1;
  localparam [ROOM_W-1:0] BURST_ROOM = BURST_BEATS[ROOM_W-1:0];

  // CURRENT AND NEXT JOB
  reg                     prs_wf_job_active;
  reg                     prs_wf_job_slot;
  reg  [      ADDR_W-1:0] prs_wf_job_next_addr;
  reg  [BEATS_LEFT_W-1:0] prs_wf_job_beats_left;
  reg                     prs_wf_next_valid;
  reg                     prs_wf_next_slot;
  reg  [      SLOT_W-1:0] prs_wf_issue_slot;

  // BURST SIZE
  // Only the first burst of a job can start inside a 1 KiB block, so the next
  // address is the next block and never waits for the burst length.
  wire [      ROOM_W-1:0] prs_wf_room;
  wire                    prs_wf_room_fits;
  wire                    prs_wf_final_burst;
  // A burst length minus one always fits in BEAT_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      ROOM_W-1:0] prs_wf_burst_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      ADDR_W-1:0] prs_wf_block_next;

  assign prs_wf_room = BURST_ROOM - {1'b0, prs_wf_job_next_addr[BYTE_W+:BEAT_W]};
  assign prs_wf_room_fits = (prs_wf_job_beats_left[BEATS_LEFT_W-1:ROOM_W] == 0)
      && (prs_wf_job_beats_left[ROOM_W-1:0] <= prs_wf_room);
  assign prs_wf_final_burst = prs_wf_room_fits;
  assign prs_wf_burst_last = (prs_wf_room_fits ? prs_wf_job_beats_left[ROOM_W-1:0] : prs_wf_room)
      - 1'b1;
  assign prs_wf_block_next = {prs_wf_job_next_addr[ADDR_W-1:BOUNDARY_W] + 1'b1, {BOUNDARY_W{1'b0}}};

  // ISSUE CONDITION
  wire prs_wf_ar_free = !prs_wf_ar_valid || prs_wf_ar_ready;
  wire prs_wf_issue = prs_wf_job_active && !prs_wf_flush_req
      && !prs_wf_slot_busy[prs_wf_issue_slot] && !prs_wf_flight_full && prs_wf_ar_free;
  wire prs_wf_job_done = prs_wf_issue && prs_wf_final_burst;
  wire prs_wf_job_free = !prs_wf_job_active || prs_wf_job_done;
  wire prs_wf_cmd_take = prs_wf_cmd_valid && prs_wf_cmd_ready;

  // A command is taken only while none waits, and it goes straight to the
  // job registers when the job before it has issued its last burst.
  wire prs_wf_cmd_direct = prs_wf_cmd_take && prs_wf_job_free;
  wire prs_wf_job_load = (prs_wf_next_valid || prs_wf_cmd_direct) && prs_wf_job_free;
  wire prs_wf_load_slot = prs_wf_next_valid ? prs_wf_next_slot : prs_wf_cmd_slot;

  assign prs_wf_alloc = prs_wf_issue;
  assign prs_wf_alloc_slot = prs_wf_issue_slot;
  assign prs_wf_alloc_len = prs_wf_burst_last[BEAT_W-1:0];
  assign prs_wf_alloc_job = prs_wf_job_slot;
  assign prs_wf_alloc_final = prs_wf_final_burst;

  // COMMAND QUEUE
  // One command waits behind the running job, so the next job's first burst
  // follows the current job's last burst without a gap.
  wire prs_wf_next_valid_d = (prs_wf_cmd_take && !prs_wf_cmd_direct)
      || (prs_wf_next_valid && !prs_wf_job_load);

  // The R ready is low in reset and high on every later cycle, so it holds the
  // command ready low in reset without a flop of its own.
  assign prs_wf_cmd_ready = !prs_wf_next_valid && prs_wf_r_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_next_valid <= 1'b0;
      prs_wf_next_slot  <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_next_valid <= 1'b0;
      prs_wf_next_slot  <= 1'b0;
    end else begin
      prs_wf_next_valid <= prs_wf_next_valid_d;
      if (prs_wf_cmd_take) begin
        prs_wf_next_slot <= prs_wf_cmd_slot;
      end
    end
  end

  // JOB STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_job_active     <= 1'b0;
      prs_wf_job_slot       <= 1'b0;
      prs_wf_job_next_addr  <= {ADDR_W{1'b0}};
      prs_wf_job_beats_left <= {BEATS_LEFT_W{1'b0}};
      prs_wf_issue_slot     <= {SLOT_W{1'b0}};
    end else if (prs_wf_flush) begin
      prs_wf_job_active     <= 1'b0;
      prs_wf_job_slot       <= 1'b0;
      prs_wf_job_next_addr  <= {ADDR_W{1'b0}};
      prs_wf_job_beats_left <= {BEATS_LEFT_W{1'b0}};
      prs_wf_issue_slot     <= {SLOT_W{1'b0}};
    end else begin
      if (prs_wf_job_load) begin
        prs_wf_job_active <= 1'b1;
        prs_wf_job_slot <= prs_wf_load_slot;
        prs_wf_job_next_addr <= prs_wf_job_addr[prs_wf_load_slot*ADDR_W+:ADDR_W];
        prs_wf_job_beats_left <= prs_wf_job_len[prs_wf_load_slot*LEN_W+BYTE_W+:BEATS_LEFT_W];
      end else if (prs_wf_job_done) begin
        prs_wf_job_active <= 1'b0;
      end else if (prs_wf_issue) begin
        prs_wf_job_next_addr <= prs_wf_block_next;
        prs_wf_job_beats_left <= prs_wf_job_beats_left - {{(BEATS_LEFT_W - ROOM_W) {1'b0}}, prs_wf_room};
      end
      if (prs_wf_issue) begin
        prs_wf_issue_slot <= prs_wf_issue_slot + 1'b1;
      end
    end
  end

  // READ ADDRESS REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_ar_valid <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_ar_valid <= 1'b0;
    end else if (prs_wf_ar_free) begin
      prs_wf_ar_valid <= prs_wf_issue;
    end
  end

  always @(posedge clk) begin
    if (prs_wf_issue) begin
      prs_wf_ar_id   <= prs_wf_issue_slot[ID_W-1:0];
      prs_wf_ar_addr <= prs_wf_job_next_addr;
      prs_wf_ar_len  <= prs_wf_alloc_len;
    end
  end

endmodule
