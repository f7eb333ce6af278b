// Job commands to the weight fetch, the activation unit and the tiler.
module prs_seq_issue (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire hold,

    // SLOTS
    input  wire       load,
    input  wire [1:0] runnable,
    input  wire [1:0] fence,
    input  wire [1:0] wf_done,
    input  wire [1:0] act_done,
    input  wire [1:0] tile_done,
    input  wire       oldest,
    output reg        alloc_slot,
    output wire [1:0] wf_sent,
    output wire [1:0] act_sent,
    output wire [1:0] tiled,

    // WEIGHT FETCH
    output reg  prs_seq_wf_valid,
    input  wire prs_wf_cmd_ready,
    output reg  prs_seq_wf_slot,

    // ACTIVATIONS
    output reg  prs_seq_act_valid,
    input  wire prs_act_cmd_ready,
    output reg  prs_seq_act_slot,

    // TILER
    input  wire tiler_idle,
    input  wire tiler_last,
    output wire tile_start,
    output reg  tile_slot
);

  // Slots are taken and served in ring order, so each stream keeps its own
  // slot pointer.
  wire wf_fire = prs_seq_wf_valid && prs_wf_cmd_ready;
  wire act_fire = prs_seq_act_valid && prs_act_cmd_ready;

  wire wf_want = runnable[prs_seq_wf_slot] && !wf_done[prs_seq_wf_slot];
  wire act_want = runnable[prs_seq_act_slot] && !act_done[prs_seq_act_slot] &&
      (!fence[prs_seq_act_slot] || (oldest == prs_seq_act_slot));

  assign wf_sent = {wf_fire && prs_seq_wf_slot, wf_fire && !prs_seq_wf_slot};
  assign act_sent = {act_fire && prs_seq_act_slot, act_fire && !prs_seq_act_slot};
  assign tiled = {tiler_last && tile_slot, tiler_last && !tile_slot};
  assign tile_start = tiler_idle && !hold && runnable[tile_slot] && act_done[tile_slot] &&
      !tile_done[tile_slot];

  // SLOT ALLOCATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_slot <= 1'b0;
    end else if (flush) begin
      alloc_slot <= 1'b0;
    end else if (load) begin
      alloc_slot <= !alloc_slot;
    end
  end

  // WEIGHT FETCH COMMAND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_seq_wf_valid <= 1'b0;
      prs_seq_wf_slot  <= 1'b0;
    end else if (flush) begin
      prs_seq_wf_valid <= 1'b0;
      prs_seq_wf_slot  <= 1'b0;
    end else if (wf_fire) begin
      prs_seq_wf_valid <= 1'b0;
      prs_seq_wf_slot  <= !prs_seq_wf_slot;
    end else if (!prs_seq_wf_valid && wf_want && !hold) begin
      prs_seq_wf_valid <= 1'b1;
    end
  end

  // ACTIVATION COMMAND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_seq_act_valid <= 1'b0;
      prs_seq_act_slot  <= 1'b0;
    end else if (flush) begin
      prs_seq_act_valid <= 1'b0;
      prs_seq_act_slot  <= 1'b0;
    end else if (act_fire) begin
      prs_seq_act_valid <= 1'b0;
      prs_seq_act_slot  <= !prs_seq_act_slot;
    end else if (!prs_seq_act_valid && act_want && !hold) begin
      prs_seq_act_valid <= 1'b1;
    end
  end

  // TILER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_slot <= 1'b0;
    end else if (flush) begin
      tile_slot <= 1'b0;
    end else if (tiler_last) begin
      tile_slot <= !tile_slot;
    end
  end

endmodule
