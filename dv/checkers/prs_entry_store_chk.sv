// Bound checker of the two-bank entry store.
module prs_entry_store_chk #(
    parameter integer WORD_W   = 256,
    parameter integer INDEX_W  = 6,
    parameter integer REGION_W = 3,
    parameter integer ADDR_W   = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                clear,
    input wire                wr_valid,
    input wire                wr_ready,
    input wire [REGION_W-1:0] wr_region,
    input wire [ INDEX_W-2:0] wr_beat,
    input wire [2*WORD_W-1:0] wr_data,
    input wire                rd_valid,
    input wire                rd_need,
    input wire [REGION_W-1:0] rd_region,
    input wire [         1:0] bank_used,
    input wire [         1:0] bank_rd,
    input wire [  ADDR_W-1:0] bank0_rd_addr,
    input wire [  ADDR_W-1:0] bank1_rd_addr,
    input wire [         1:0] tag_valid,
    input wire [  ADDR_W-1:0] bank0_tag,
    input wire [  ADDR_W-1:0] bank1_tag,
    input wire [         1:0] port_ce,
    input wire [         1:0] port_we,
    input wire [  ADDR_W-1:0] bank0_addr,
    input wire [  ADDR_W-1:0] bank1_addr,
    input wire [  WORD_W-1:0] bank0_wdata,
    input wire [  WORD_W-1:0] bank1_wdata
);

  wire fetch = rd_valid && rd_need;
  wire accept = wr_valid && wr_ready;
  wire [ADDR_W-1:0] wr_addr = {wr_region, wr_beat};

  // LAST READ OF EACH BANK
  // The address each bank last read at its port, and whether a write has
  // hit that address since, so the kept word is no longer the stored one.
  reg [ADDR_W-1:0] last_addr[0:1];
  reg [1:0] last_known;
  reg [1:0] last_stale;

  wire [ADDR_W-1:0] port_addr[0:1];
  assign port_addr[0] = bank0_addr;
  assign port_addr[1] = bank1_addr;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_last
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_addr[bank]  <= {ADDR_W{1'b0}};
          last_known[bank] <= 1'b0;
          last_stale[bank] <= 1'b0;
        end else if (port_ce[bank] && !port_we[bank]) begin
          last_addr[bank]  <= port_addr[bank];
          last_known[bank] <= 1'b1;
          last_stale[bank] <= 1'b0;
        end else if (port_ce[bank] && port_we[bank] && (port_addr[bank] == last_addr[bank])) begin
          last_stale[bank] <= 1'b1;
        end
      end
    end
  endgenerate

  // Disable iff samples rst_n on the clock, which the design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // WRITE HANDSHAKE
  // A bank is written only for an accepted beat, both halves together at
  // the beat's address.
  a_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (port_ce[0] && port_we[0]) || (port_ce[1] && port_we[1]) |-> accept);

  a_write_both_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (port_ce == 2'b11) && (port_we == 2'b11) && (bank0_addr == wr_addr)
      && (bank1_addr == wr_addr) && ({bank1_wdata, bank0_wdata} == wr_data));

  // A beat waiting for the port keeps its address and data.
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready && !clear) |=> (wr_valid && $stable(
      {wr_region, wr_beat, wr_data}
  )));

  // READS
  // A read that misses the tag owns its bank's port, so no write shares the
  // cycle.
  a_bank0_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_rd[0] |-> port_ce[0] && !port_we[0] && (bank0_addr == bank0_rd_addr));

  a_bank1_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_rd[1] |-> port_ce[1] && !port_we[1] && (bank1_addr == bank1_rd_addr));

  // A tag stands for the word its bank holds from its last read, so a write
  // to that address must clear it.
  a_bank0_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid[0] |-> last_known[0] && (last_addr[0] == bank0_tag) && !last_stale[0]);

  a_bank1_tag_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid[1] |-> last_known[1] && (last_addr[1] == bank1_tag) && !last_stale[1]);

  // In the cycle after a fetch, each bank it uses holds the asked-for word,
  // read in the cycle before or kept from an earlier read with no write to
  // it since. Which of the two the RAM passes on is checked in its own
  // checker.
  a_bank0_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch && bank_used[0]) |=> last_known[0] && (last_addr[0] == $past(
      bank0_rd_addr
  )) && !last_stale[0]);

  a_bank1_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch && bank_used[1]) |=> last_known[1] && (last_addr[1] == $past(
      bank1_rd_addr
  )) && !last_stale[1]);

  // PROGRESS
  // The store alone does not bound a beat's wait, because every fetch that
  // misses a tag takes the port. Its users read only regions whose writes
  // are complete, so a waiting beat is never in the region being read, and
  // the wait ends once the reads of the complete regions do.
  a_wait_other_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |-> (rd_region != wr_region));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_entry_store prs_entry_store_chk #(
    .WORD_W  (WORD_W),
    .INDEX_W (INDEX_W),
    .REGION_W(REGION_W),
    .ADDR_W  (ADDR_W)
) u_prs_entry_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_region    (wr_region),
    .wr_beat      (wr_beat),
    .wr_data      (wr_data),
    .rd_valid     (rd_valid),
    .rd_need      (rd_need),
    .rd_region    (rd_region),
    .bank_used    ({bank1_used, bank0_used}),
    .bank_rd      ({bank1_rd, bank0_rd}),
    .bank0_rd_addr(bank0_rd_addr),
    .bank1_rd_addr(bank1_rd_addr),
    .tag_valid    ({bank1_tag_valid, bank0_tag_valid}),
    .bank0_tag    (bank0_tag),
    .bank1_tag    (bank1_tag),
    .port_ce      ({u_bank1.ce, u_bank0.ce}),
    .port_we      ({u_bank1.we, u_bank0.we}),
    .bank0_addr   (u_bank0.addr),
    .bank1_addr   (u_bank1.addr),
    .bank0_wdata  (u_bank0.wdata),
    .bank1_wdata  (u_bank1.wdata)
);
