// Packed views of the reorder buffer's arrays, which the proofs cannot name.
module prs_wf_rob_view #(
    parameter integer IDS    = 2,
    parameter integer SLOTS  = 4,
    parameter integer LAP_W  = 1,
    parameter integer BEAT_W = 1
) (
    input wire [ LAP_W-1:0] lap [0:  IDS-1],
    input wire [BEAT_W-1:0] beat[0:  IDS-1],
    input wire [BEAT_W-1:0] len [0:SLOTS-1]
);

  wire [  IDS*LAP_W-1:0] id_lap;
  wire [ IDS*BEAT_W-1:0] id_beat;
  wire [SLOTS*BEAT_W-1:0] slot_len;

  genvar id;
  genvar slot;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_id
      assign id_lap[id*LAP_W+:LAP_W] = lap[id];
      assign id_beat[id*BEAT_W+:BEAT_W] = beat[id];
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign slot_len[slot*BEAT_W+:BEAT_W] = len[slot];
    end
  endgenerate

endmodule

module prs_ram_view #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 2
) (
    input wire [WIDTH-1:0] word     [0:DEPTH-1],
    input wire [WIDTH-1:0] read_word
);

  wire [DEPTH*WIDTH-1:0] words;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_word
      assign words[index*WIDTH+:WIDTH] = word[index];
    end
  endgenerate

endmodule

bind prs_wf_rob prs_wf_rob_view #(
    .IDS   (IDS),
    .SLOTS (SLOTS),
    .LAP_W (LAP_W),
    .BEAT_W(BEAT_W)
) u_view (
    .lap (prs_wf_id_lap),
    .beat(prs_wf_id_beat),
    .len (prs_wf_slot_len)
);

bind prs_ram_sp prs_ram_view #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_view (
    .word     (g_model.mem),
    .read_word(g_model.rdata_reg)
);
