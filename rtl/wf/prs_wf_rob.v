// Weight fetch reorder buffer: R beat placement, parity banks and drain read.
module prs_wf_rob #(
    parameter integer SLOTS       = 32,
    parameter integer FLIGHT      = 16,
    parameter integer BURST_BEATS = 16,
    parameter integer IDS         = 4,
    parameter integer SLOT_W      = 5,
    parameter integer BEAT_W      = 4,
    parameter integer ID_W        = 2,
    parameter integer DATA_W      = 512,
    parameter integer SKID_DEPTH  = 3,
    parameter integer SKID_CNT_W  = 3
) (
    input wire clk,
    input wire rst_n,
    input wire prs_wf_flush,

    // SLOT ALLOCATION
    input  wire              prs_wf_alloc,
    input  wire [SLOT_W-1:0] prs_wf_alloc_slot,
    input  wire [BEAT_W-1:0] prs_wf_alloc_len,
    input  wire              prs_wf_alloc_job,
    input  wire              prs_wf_alloc_final,
    output reg  [ SLOTS-1:0] prs_wf_slot_busy,
    output wire              prs_wf_flight_full,
    output wire              prs_wf_pending,

    // READ DATA
    input  wire              prs_wf_r_valid,
    output reg               prs_wf_r_ready,
    input  wire [  ID_W-1:0] prs_wf_r_id,
    input  wire [DATA_W-1:0] prs_wf_r_data,
    input  wire [       1:0] prs_wf_r_resp,

    // DRAIN
    input  wire              prs_wf_drain_room,
    output reg               prs_wf_rd_valid_s2,
    output wire [DATA_W-1:0] prs_wf_rd_data_s2,
    output reg  [       1:0] prs_wf_rd_resp_s2,
    output reg               prs_wf_rd_last_s2,
    output reg               prs_wf_rd_job_s2
);

  localparam integer LAP_W = SLOT_W - ID_W;
  localparam integer ENTRIES = SLOTS * BURST_BEATS;
  localparam integer ENTRY_W = SLOT_W + BEAT_W;
  localparam integer BANK_DEPTH = ENTRIES / 2;
  localparam integer BANK_AW = ENTRY_W - 1;
  localparam integer SKID_W = BANK_AW + DATA_W;
  localparam [SKID_CNT_W-1:0] SKID_FULL = SKID_DEPTH[SKID_CNT_W-1:0];
  localparam integer FLIGHT_W = $clog2(FLIGHT + 1);
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = FLIGHT[FLIGHT_W-1:0];

  // SLOT TABLE
  reg [  SLOTS-1:0] prs_wf_slot_pend;
  reg [ BEAT_W-1:0] prs_wf_slot_len   [  0:SLOTS-1];
  reg [  SLOTS-1:0] prs_wf_slot_job;
  reg [  SLOTS-1:0] prs_wf_slot_final;

  // BEAT STATE
  reg [ENTRIES-1:0] prs_wf_beat_ready;
  reg [        1:0] prs_wf_beat_resp  [0:ENTRIES-1];

  // R PLACEMENT STATE
  reg [  LAP_W-1:0] prs_wf_id_lap     [    0:IDS-1];
  reg [ BEAT_W-1:0] prs_wf_id_beat    [    0:IDS-1];

  // DRAIN STATE
  reg [ SLOT_W-1:0] prs_wf_drain_slot;
  reg [ BEAT_W-1:0] prs_wf_drain_beat;

  // R CAPTURE
  reg               prs_wf_r_valid_s1;
  reg [   ID_W-1:0] prs_wf_r_id_s1;
  reg [ DATA_W-1:0] prs_wf_r_data_s1;
  reg [        1:0] prs_wf_r_resp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_r_ready    <= 1'b0;
      prs_wf_r_valid_s1 <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_r_ready    <= 1'b1;
      prs_wf_r_valid_s1 <= 1'b0;
    end else begin
      prs_wf_r_ready    <= 1'b1;
      prs_wf_r_valid_s1 <= prs_wf_r_valid && prs_wf_r_ready;
    end
  end

  always @(posedge clk) begin
    if (prs_wf_r_valid && prs_wf_r_ready) begin
      prs_wf_r_id_s1   <= prs_wf_r_id;
      prs_wf_r_data_s1 <= prs_wf_r_data;
      prs_wf_r_resp_s1 <= prs_wf_r_resp;
    end
  end

  // R PLACEMENT
  // Burst k goes out on ID k mod IDS into slot k mod SLOTS, so the slot of an
  // ID's oldest burst is its lap count above the ID bits.
  wire    [ SLOT_W-1:0] prs_wf_r_slot_s1 = {prs_wf_id_lap[prs_wf_r_id_s1], prs_wf_r_id_s1};
  wire    [ BEAT_W-1:0] prs_wf_r_beat_s1 = prs_wf_id_beat[prs_wf_r_id_s1];
  wire                  prs_wf_r_end_s1 = (prs_wf_r_beat_s1 == prs_wf_slot_len[prs_wf_r_slot_s1]);

  reg                   prs_wf_w_valid_s2;
  reg     [ENTRY_W-1:0] prs_wf_w_entry_s2;
  reg     [ DATA_W-1:0] prs_wf_w_data_s2;
  reg     [        1:0] prs_wf_w_resp_s2;

  integer               id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (id = 0; id < IDS; id = id + 1) begin
        prs_wf_id_lap[id]  <= {LAP_W{1'b0}};
        prs_wf_id_beat[id] <= {BEAT_W{1'b0}};
      end
      prs_wf_w_valid_s2 <= 1'b0;
    end else if (prs_wf_flush) begin
      for (id = 0; id < IDS; id = id + 1) begin
        prs_wf_id_lap[id]  <= {LAP_W{1'b0}};
        prs_wf_id_beat[id] <= {BEAT_W{1'b0}};
      end
      prs_wf_w_valid_s2 <= 1'b0;
    end else begin
      prs_wf_w_valid_s2 <= prs_wf_r_valid_s1;
      if (prs_wf_r_valid_s1) begin
        if (prs_wf_r_end_s1) begin
          prs_wf_id_lap[prs_wf_r_id_s1]  <= prs_wf_id_lap[prs_wf_r_id_s1] + 1'b1;
          prs_wf_id_beat[prs_wf_r_id_s1] <= {BEAT_W{1'b0}};
        end else begin
          prs_wf_id_beat[prs_wf_r_id_s1] <= prs_wf_r_beat_s1 + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (prs_wf_r_valid_s1) begin
      prs_wf_w_entry_s2 <= {prs_wf_r_slot_s1, prs_wf_r_beat_s1};
      prs_wf_w_data_s2  <= prs_wf_r_data_s1;
      prs_wf_w_resp_s2  <= prs_wf_r_resp_s1;
    end
  end

  // RRESP PER BEAT
  always @(posedge clk) begin
    if (prs_wf_w_valid_s2) begin
      prs_wf_beat_resp[prs_wf_w_entry_s2] <= prs_wf_w_resp_s2;
    end
  end

  // DRAIN REQUEST
  wire [ENTRY_W-1:0] prs_wf_drain_entry = {prs_wf_drain_slot, prs_wf_drain_beat};
  wire prs_wf_drain_bank = prs_wf_drain_beat[0];
  wire prs_wf_drain_req = prs_wf_beat_ready[prs_wf_drain_entry] && prs_wf_drain_room;
  wire prs_wf_drain_end = (prs_wf_drain_beat == prs_wf_slot_len[prs_wf_drain_slot]);
  wire prs_wf_drain_go;

  // PARITY BANKS
  // The drain wins a bank conflict and the losing beat waits in its bank's
  // skid. A skid about to overflow wins instead, so no beat is ever dropped.
  // Each press costs a drain cycle. Two-entry skids pressed on 2 to 3% of
  // cycles when the port ran ahead of the drain, so the skids hold three.
  wire [1:0] prs_wf_bank_write;
  wire [1:0] prs_wf_bank_block;
  wire [BANK_AW-1:0] prs_wf_bank_waddr[0:1];
  wire [DATA_W-1:0] prs_wf_bank_rdata[0:1];
  reg prs_wf_rd_bank_s2;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire in_valid = prs_wf_w_valid_s2 && (prs_wf_w_entry_s2[0] == bank);
      wire skid_valid;
      wire [SKID_W-1:0] skid_head;
      wire [SKID_CNT_W-1:0] skid_count;
      // A full skid always writes, so it never refuses a beat (see the checker).
      /* verilator lint_off UNUSEDSIGNAL */
      wire skid_in_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      // The wrapper FIFO refuses a push when full even if it pops in the same
      // cycle, so the skid presses one entry early.
      wire skid_press = (skid_count == SKID_FULL) || ((skid_count == SKID_FULL - 1'b1) && in_valid);
      wire drain_here = prs_wf_drain_req && (prs_wf_drain_bank == bank);
      wire candidate = skid_valid || in_valid;
      wire write = candidate && (!drain_here || skid_press);
      wire push = in_valid && !(write && !skid_valid);
      wire [BANK_AW-1:0] read_addr = prs_wf_drain_entry[ENTRY_W-1:1];
      wire [BANK_AW-1:0] write_addr;
      wire [DATA_W-1:0] write_data;

      assign write_addr = skid_valid ? skid_head[DATA_W+:BANK_AW] : prs_wf_w_entry_s2[ENTRY_W-1:1];
      assign write_data = skid_valid ? skid_head[DATA_W-1:0] : prs_wf_w_data_s2;
      assign prs_wf_bank_write[bank] = write;
      assign prs_wf_bank_block[bank] = drain_here && write;
      assign prs_wf_bank_waddr[bank] = write_addr;

      prs_fifo #(
          .WIDTH(SKID_W),
          .DEPTH(SKID_DEPTH),
          .CNT_W(SKID_CNT_W)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (prs_wf_flush),
          .in_valid (push),
          .in_ready (skid_in_ready),
          .in_data  ({prs_wf_w_entry_s2[ENTRY_W-1:1], prs_wf_w_data_s2}),
          .out_valid(skid_valid),
          .out_ready(write),
          .out_data (skid_head),
          .count    (skid_count)
      );

      prs_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (DATA_W),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk  (clk),
          .ce   (write || (prs_wf_drain_go && drain_here)),
          .we   (write),
          .addr (write ? write_addr : read_addr),
          .wdata(write_data),
          .rdata(prs_wf_bank_rdata[bank])
      );
    end
  endgenerate

  assign prs_wf_drain_go = prs_wf_drain_req && !(|prs_wf_bank_block);
  assign prs_wf_rd_data_s2 = prs_wf_bank_rdata[prs_wf_rd_bank_s2];
  assign prs_wf_pending = |prs_wf_slot_pend;

  // BURSTS IN FLIGHT
  // A burst leaves the count when its last beat reaches s1, one cycle after
  // the port, so the count never falls below the bursts open on the port.
  reg  [FLIGHT_W-1:0] prs_wf_flight;
  wire                prs_wf_r_done_s1 = prs_wf_r_valid_s1 && prs_wf_r_end_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_flight <= {FLIGHT_W{1'b0}};
    end else if (prs_wf_flush) begin
      prs_wf_flight <= {FLIGHT_W{1'b0}};
    end else if (prs_wf_alloc && !prs_wf_r_done_s1) begin
      prs_wf_flight <= prs_wf_flight + 1'b1;
    end else if (!prs_wf_alloc && prs_wf_r_done_s1) begin
      prs_wf_flight <= prs_wf_flight - 1'b1;
    end
  end

  assign prs_wf_flight_full = (prs_wf_flight == FLIGHT_MAX);

  // SLOT AND BEAT BOOKKEEPING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_slot_busy  <= {SLOTS{1'b0}};
      prs_wf_slot_pend  <= {SLOTS{1'b0}};
      prs_wf_beat_ready <= {ENTRIES{1'b0}};
      prs_wf_drain_slot <= {SLOT_W{1'b0}};
      prs_wf_drain_beat <= {BEAT_W{1'b0}};
    end else if (prs_wf_flush) begin
      prs_wf_slot_busy  <= {SLOTS{1'b0}};
      prs_wf_slot_pend  <= {SLOTS{1'b0}};
      prs_wf_beat_ready <= {ENTRIES{1'b0}};
      prs_wf_drain_slot <= {SLOT_W{1'b0}};
      prs_wf_drain_beat <= {BEAT_W{1'b0}};
    end else begin
      if (prs_wf_alloc) begin
        prs_wf_slot_busy[prs_wf_alloc_slot] <= 1'b1;
        prs_wf_slot_pend[prs_wf_alloc_slot] <= 1'b1;
      end
      if (prs_wf_r_done_s1) begin
        prs_wf_slot_pend[prs_wf_r_slot_s1] <= 1'b0;
      end
      if (prs_wf_bank_write[0]) begin
        prs_wf_beat_ready[{prs_wf_bank_waddr[0], 1'b0}] <= 1'b1;
      end
      if (prs_wf_bank_write[1]) begin
        prs_wf_beat_ready[{prs_wf_bank_waddr[1], 1'b1}] <= 1'b1;
      end
      if (prs_wf_drain_go) begin
        prs_wf_beat_ready[prs_wf_drain_entry] <= 1'b0;
        if (prs_wf_drain_end) begin
          prs_wf_slot_busy[prs_wf_drain_slot] <= 1'b0;
          prs_wf_drain_slot <= prs_wf_drain_slot + 1'b1;
          prs_wf_drain_beat <= {BEAT_W{1'b0}};
        end else begin
          prs_wf_drain_beat <= prs_wf_drain_beat + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (prs_wf_alloc) begin
      prs_wf_slot_len[prs_wf_alloc_slot]   <= prs_wf_alloc_len;
      prs_wf_slot_job[prs_wf_alloc_slot]   <= prs_wf_alloc_job;
      prs_wf_slot_final[prs_wf_alloc_slot] <= prs_wf_alloc_final;
    end
  end

  // READ DATA STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wf_rd_valid_s2 <= 1'b0;
    end else if (prs_wf_flush) begin
      prs_wf_rd_valid_s2 <= 1'b0;
    end else begin
      prs_wf_rd_valid_s2 <= prs_wf_drain_go;
    end
  end

  always @(posedge clk) begin
    if (prs_wf_drain_go) begin
      prs_wf_rd_bank_s2 <= prs_wf_drain_bank;
      prs_wf_rd_resp_s2 <= prs_wf_beat_resp[prs_wf_drain_entry];
      prs_wf_rd_last_s2 <= prs_wf_drain_end && prs_wf_slot_final[prs_wf_drain_slot];
      prs_wf_rd_job_s2  <= prs_wf_slot_job[prs_wf_drain_slot];
    end
  end

endmodule
