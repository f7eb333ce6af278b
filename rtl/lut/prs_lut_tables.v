// Lookup tables of the array: every lane's 40 entries in a spare and a read copy.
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
    input  wire [       LANE_W-1:0] prs_tbl_tw_lane,
    input  wire                     prs_tbl_tw_rep,
    input  wire [       DATA_W-1:0] prs_tbl_tw_data,
    input  wire                     prs_lut_load,
    input  wire [LANES*INDEX_W-1:0] prs_lut_index_s3,
    input  wire [        LANES-1:0] prs_lut_neg_s3,
    output reg  [  LANES*VAL_W-1:0] prs_lut_lookup_s4
);

  localparam integer THIRD = LANES / 3;
  localparam integer ENTRIES = DATA_W / VAL_W;

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer BASE = lane % THIRD;
      localparam [LANE_W-1:0] SELF_LANE = lane;
      localparam [LANE_W-1:0] BASE_LANE = BASE[LANE_W-1:0];

      // SPARE TABLE
      // The builder writes a lane whole, so both copies load on gated clocks
      // and need no enable mux. A replicated write also lands in the same
      // lane of the other two thirds. Quarter tables are never replicated.
      wire hit_lane = (prs_tbl_tw_lane == SELF_LANE)
          || ((REPLICATE != 0) && prs_tbl_tw_rep && (prs_tbl_tw_lane == BASE_LANE));
      wire [DATA_W-1:0] spare_q;

      prs_gated_reg #(
          .WIDTH(DATA_W)
      ) u_spare (
          .clk (clk),
          .load(prs_tbl_tw_valid && hit_lane),
          .d   (prs_tbl_tw_data),
          .q   (spare_q)
      );

      // READ TABLE
      // Lookups read only this copy, so a lane needs one 40-way select
      // and no bank mux.
      wire [DATA_W-1:0] read_q;

      prs_gated_reg #(
          .WIDTH(DATA_W)
      ) u_read (
          .clk (clk),
          .load(prs_lut_load),
          .d   (spare_q),
          .q   (read_q)
      );

      // LOOKUP
      // Entry 0 is the constant zero and is not stored, so no select is
      // raised for it. A negative pattern takes the mirrored entry.
      wire [INDEX_W-1:0] index = prs_lut_index_s3[lane*INDEX_W+:INDEX_W];
      wire [ENTRIES-1:0] select;

      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_slot
        localparam [INDEX_W-1:0] CODE = slot + 1;
        assign select[slot] = (index == CODE);
      end

      reg [VAL_W-1:0] entry;
      integer item;

      always @(*) begin
        entry = {VAL_W{1'b0}};
        for (item = 0; item < ENTRIES; item = item + 1) begin
          entry = entry | ({VAL_W{select[item]}} & read_q[item*VAL_W+:VAL_W]);
        end
      end

      always @(posedge clk) begin
        prs_lut_lookup_s4[lane*VAL_W+:VAL_W] <= prs_lut_neg_s3[lane] ? -entry : entry;
      end
    end
  endgenerate

endmodule
