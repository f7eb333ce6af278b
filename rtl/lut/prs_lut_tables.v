// Lookup tables of the array: two banks per lane in clock-gated flops.
module prs_lut_tables #(
    parameter integer LANES = 96,
    parameter integer REPLICATE = 1,  // a packed table write also fills the other thirds
    parameter integer LANE_W = 7,
    parameter integer VAL_W = 10,
    parameter integer DATA_W = 400,
    parameter integer INDEX_W = 6
) (
    input  wire                     clk,
    input  wire                     prs_tbl_tw_valid,
    input  wire                     prs_tbl_tw_bank,
    input  wire [       LANE_W-1:0] prs_tbl_tw_lane,
    input  wire                     prs_tbl_tw_rep,
    input  wire [       DATA_W-1:0] prs_tbl_tw_data,
    input  wire                     prs_lut_bank_s3,
    input  wire [LANES*INDEX_W-1:0] prs_lut_index_s3,
    input  wire [        LANES-1:0] prs_lut_neg_s3,
    output reg  [  LANES*VAL_W-1:0] prs_lut_lookup_s4
);

  localparam integer BANKS = 2;
  localparam integer THIRD = LANES / 3;

  genvar lane;
  genvar bank;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [DATA_W-1:0] entries[0:BANKS-1];

      // STORAGE
      // Each lane and bank is written whole on its own gated clock, so the
      // flops need no enable mux. A replicated write also lands in the same
      // lane of the other two thirds. Quarter tables hold one group per lane
      // and are never replicated.
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam integer BASE = lane % THIRD;
        localparam [LANE_W-1:0] SELF_LANE = lane;
        localparam [LANE_W-1:0] BASE_LANE = BASE[LANE_W-1:0];
        wire hit_lane = (prs_tbl_tw_lane == SELF_LANE)
            || ((REPLICATE != 0) && prs_tbl_tw_rep && (prs_tbl_tw_lane == BASE_LANE));
        wire write_en = prs_tbl_tw_valid && (prs_tbl_tw_bank == bank) && hit_lane;
        wire gclk;
        reg [DATA_W-1:0] table_q;

        prs_clk_gate u_gate (
            .clk (clk),
            .en  (write_en),
            .gclk(gclk)
        );

        always @(posedge gclk) begin
          table_q <= prs_tbl_tw_data;
        end

        assign entries[bank] = table_q;
      end

      // LOOKUP
      // Entry 0 is the constant zero and is not stored.
      wire [INDEX_W-1:0] index = prs_lut_index_s3[lane*INDEX_W+:INDEX_W];
      wire [DATA_W-1:0] row = entries[prs_lut_bank_s3];
      wire [INDEX_W-1:0] slot = index - 1'b1;
      wire [VAL_W-1:0] entry = (index == {INDEX_W{1'b0}}) ? {VAL_W{1'b0}} : row[slot*VAL_W+:VAL_W];

      always @(posedge clk) begin
        prs_lut_lookup_s4[lane*VAL_W+:VAL_W] <= prs_lut_neg_s3[lane] ? -entry : entry;
      end
    end
  endgenerate

endmodule
