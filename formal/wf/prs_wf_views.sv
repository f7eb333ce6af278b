// Packed views of the reorder buffer's arrays, which the proofs cannot name.
module prs_wf_rob_view #(
    parameter integer LAP_W  = 1,
    parameter integer BEAT_W = 1
) (
    input wire [ LAP_W-1:0] lap0,
    input wire [ LAP_W-1:0] lap1,
    input wire [BEAT_W-1:0] beat0,
    input wire [BEAT_W-1:0] beat1,
    input wire [BEAT_W-1:0] len0,
    input wire [BEAT_W-1:0] len1,
    input wire [BEAT_W-1:0] len2,
    input wire [BEAT_W-1:0] len3
);

  wire [ 2*LAP_W-1:0] id_lap = {lap1, lap0};
  wire [2*BEAT_W-1:0] id_beat = {beat1, beat0};
  wire [4*BEAT_W-1:0] slot_len = {len3, len2, len1, len0};

endmodule

module prs_ram_view #(
    parameter integer WIDTH = 2
) (
    input wire [WIDTH-1:0] word0,
    input wire [WIDTH-1:0] word1,
    input wire [WIDTH-1:0] word2,
    input wire [WIDTH-1:0] word3,
    input wire [WIDTH-1:0] read_word
);

  wire [4*WIDTH-1:0] words = {word3, word2, word1, word0};

endmodule

// The views are written for two IDs, four slots and four-word banks.
bind prs_wf_rob prs_wf_rob_view #(
    .LAP_W (LAP_W),
    .BEAT_W(BEAT_W)
) u_view (
    .lap0 (prs_wf_id_lap[0]),
    .lap1 (prs_wf_id_lap[1]),
    .beat0(prs_wf_id_beat[0]),
    .beat1(prs_wf_id_beat[1]),
    .len0 (prs_wf_slot_len[0]),
    .len1 (prs_wf_slot_len[1]),
    .len2 (prs_wf_slot_len[2]),
    .len3 (prs_wf_slot_len[3])
);

bind prs_ram_sp prs_ram_view #(
    .WIDTH(WIDTH)
) u_view (
    .word0    (g_model.mem[0]),
    .word1    (g_model.mem[1]),
    .word2    (g_model.mem[2]),
    .word3    (g_model.mem[3]),
    .read_word(g_model.rdata_reg)
);
