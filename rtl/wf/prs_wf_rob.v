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
    parameter integer SKID_DEPTH  = 2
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
    input  wire              prs_wf_r_err,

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
  localparam [SKID_DEPTH-1:0] SKID_FIRST = {{(SKID_DEPTH - 1) {1'b0}}, 1'b1};
  localparam integer FLIGHT_W = $clog2(FLIGHT + 1);
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = FLIGHT[FLIGHT_W-1:0];

  // SLOT TABLE
  reg [  SLOTS-1:0] prs_wf_slot_pend;
  reg [ BEAT_W-1:0] prs_wf_slot_len   [0:SLOTS-1];
  reg [  SLOTS-1:0] prs_wf_slot_job;
  reg [  SLOTS-1:0] prs_wf_slot_final;

  // BEAT STATE
  reg [ENTRIES-1:0] prs_wf_beat_err;

  // R PLACEMENT STATE
  reg [  LAP_W-1:0] prs_wf_id_lap     [  0:IDS-1];
  reg [ BEAT_W-1:0] prs_wf_id_beat    [  0:IDS-1];

  // DRAIN STATE
  reg [ SLOT_W-1:0] prs_wf_drain_slot;
  reg [ BEAT_W-1:0] prs_wf_drain_beat;

  // R CAPTURE
  reg               prs_wf_r_valid_s1;
  reg [   ID_W-1:0] prs_wf_r_id_s1;
  reg [ DATA_W-1:0] prs_wf_r_data_s1;
  reg               prs_wf_r_err_s1;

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

  // The beat registers load every cycle, because the valid bits say which
  // cycles hold a beat, and so need no enable mux.
  always @(posedge clk) begin
    prs_wf_r_id_s1   <= prs_wf_r_id;
    prs_wf_r_data_s1 <= prs_wf_r_data;
    prs_wf_r_err_s1  <= prs_wf_r_err;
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
  reg                   prs_wf_w_err_s2;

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
    prs_wf_w_entry_s2 <= {prs_wf_r_slot_s1, prs_wf_r_beat_s1};
    prs_wf_w_data_s2  <= prs_wf_r_data_s1;
    prs_wf_w_err_s2   <= prs_wf_r_err_s1;
  end

  // ERROR BIT PER BEAT
  always @(posedge clk) begin
    if (prs_wf_w_valid_s2) begin
      prs_wf_beat_err[prs_wf_w_entry_s2] <= prs_wf_w_err_s2;
    end
  end

  // DRAIN REQUEST
  // A beat is in its bank once it has passed s1 and is neither in s2 nor in
  // its bank's skid. The drain slot is the oldest busy one, so while it waits
  // for beats its ID's beat count is its own.
  wire [ENTRY_W-1:0] prs_wf_drain_entry = {prs_wf_drain_slot, prs_wf_drain_beat};
  wire prs_wf_drain_bank = prs_wf_drain_beat[0];
  wire [ID_W-1:0] prs_wf_drain_id = prs_wf_drain_slot[ID_W-1:0];
  wire prs_wf_drain_arrived = prs_wf_slot_busy[prs_wf_drain_slot]
      && (!prs_wf_slot_pend[prs_wf_drain_slot]
      || (prs_wf_drain_beat < prs_wf_id_beat[prs_wf_drain_id]));
  wire prs_wf_drain_in_s2 = prs_wf_w_valid_s2 && (prs_wf_w_entry_s2 == prs_wf_drain_entry);
  wire [1:0] prs_wf_drain_in_skid;
  wire prs_wf_beat_ready = prs_wf_drain_arrived && !prs_wf_drain_in_s2
      && !prs_wf_drain_in_skid[prs_wf_drain_bank];
  wire prs_wf_drain_req = prs_wf_beat_ready && prs_wf_drain_room;
  wire prs_wf_drain_end = (prs_wf_drain_beat == prs_wf_slot_len[prs_wf_drain_slot]);
  wire prs_wf_drain_go;

  // PARITY BANKS
  // The drain wins a bank conflict and the losing beat waits in its bank's
  // skid. A full skid wins instead when another beat arrives, so no beat is
  // ever dropped. Each press costs a drain cycle.
  wire [1:0] prs_wf_bank_block;
  // The bank writes are read by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] prs_wf_bank_write;
  wire [BANK_AW-1:0] prs_wf_bank_waddr[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] prs_wf_bank_rdata[0:1];
  reg prs_wf_rd_bank_s2;

  genvar bank;
  genvar entry;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire in_valid = prs_wf_w_valid_s2 && (prs_wf_w_entry_s2[0] == bank);
      wire [BANK_AW-1:0] read_addr = prs_wf_drain_entry[ENTRY_W-1:1];
      wire [BANK_AW-1:0] in_addr = prs_wf_w_entry_s2[ENTRY_W-1:1];

      // SKID
      // Each entry loads whole on its own gated clock, and one-hot pointers make
      // the bank write data one AND-OR of the held entries and the s2 beat. A
      // full skid presses when a beat arrives, and the beat takes the freed entry.
      reg [SKID_DEPTH-1:0] skid_held;
      reg [SKID_DEPTH-1:0] skid_read_sel;
      reg [SKID_DEPTH-1:0] skid_write_sel;
      wire [SKID_DEPTH*SKID_W-1:0] skid_entries;
      wire [SKID_DEPTH-1:0] skid_match;
      wire [SKID_DEPTH-1:0] skid_head_sel = skid_read_sel & skid_held;
      wire skid_valid = |skid_held;
      wire skid_full = &skid_held;
      wire skid_press = skid_full && in_valid;
      wire drain_here = prs_wf_drain_req && (prs_wf_drain_bank == bank);
      wire candidate = skid_valid || in_valid;
      wire write = candidate && (!drain_here || skid_press);
      wire push = in_valid && !(write && !skid_valid);
      wire pop = skid_valid && write;
      reg [SKID_W-1:0] write_entry;
      wire [BANK_AW-1:0] write_addr = write_entry[DATA_W+:BANK_AW];
      wire [DATA_W-1:0] write_data = write_entry[DATA_W-1:0];

      integer held_index;

      always @(*) begin
        write_entry = {in_addr, prs_wf_w_data_s2} & {SKID_W{!skid_valid}};
        for (held_index = 0; held_index < SKID_DEPTH; held_index = held_index + 1) begin
          write_entry = write_entry | (skid_entries[held_index*SKID_W+:SKID_W]
              & {SKID_W{skid_head_sel[held_index]}});
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          skid_held      <= {SKID_DEPTH{1'b0}};
          skid_read_sel  <= SKID_FIRST;
          skid_write_sel <= SKID_FIRST;
        end else if (prs_wf_flush) begin
          skid_held      <= {SKID_DEPTH{1'b0}};
          skid_read_sel  <= SKID_FIRST;
          skid_write_sel <= SKID_FIRST;
        end else begin
          // Clear before set, because a press pops and pushes the same entry.
          skid_held <= (skid_held & ~(skid_read_sel & {SKID_DEPTH{pop}}))
              | (skid_write_sel & {SKID_DEPTH{push}});
          if (push) begin
            skid_write_sel <= {skid_write_sel[SKID_DEPTH-2:0], skid_write_sel[SKID_DEPTH-1]};
          end
          if (pop) begin
            skid_read_sel <= {skid_read_sel[SKID_DEPTH-2:0], skid_read_sel[SKID_DEPTH-1]};
          end
        end
      end

      for (entry = 0; entry < SKID_DEPTH; entry = entry + 1) begin : g_skid
        wire load = push && skid_write_sel[entry];
        wire [SKID_W-1:0] held_beat;

        prs_gated_reg #(
            .WIDTH(SKID_W)
        ) u_entry (
            .clk (clk),
            .load(load),
            .d   ({in_addr, prs_wf_w_data_s2}),
            .q   (held_beat)
        );

        assign skid_entries[entry*SKID_W+:SKID_W] = held_beat;
        assign skid_match[entry] = skid_held[entry] && (held_beat[DATA_W+:BANK_AW] == read_addr);
      end

      assign prs_wf_drain_in_skid[bank] = |skid_match;

      // BANK
      assign prs_wf_bank_write[bank] = write;
      assign prs_wf_bank_block[bank] = drain_here && write;
      assign prs_wf_bank_waddr[bank] = write_addr;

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
      prs_wf_drain_slot <= {SLOT_W{1'b0}};
      prs_wf_drain_beat <= {BEAT_W{1'b0}};
    end else if (prs_wf_flush) begin
      prs_wf_slot_busy  <= {SLOTS{1'b0}};
      prs_wf_slot_pend  <= {SLOTS{1'b0}};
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
      if (prs_wf_drain_go) begin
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
      prs_wf_rd_resp_s2 <= {prs_wf_beat_err[prs_wf_drain_entry], 1'b0};
      prs_wf_rd_last_s2 <= prs_wf_drain_end && prs_wf_slot_final[prs_wf_drain_slot];
      prs_wf_rd_job_s2  <= prs_wf_slot_job[prs_wf_drain_slot];
    end
  end

endmodule
