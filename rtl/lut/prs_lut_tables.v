// Lookup tables of the array: the pair entries of each lane in a spare and a read copy.
module prs_lut_tables #(
    parameter integer LANES = 96,
    parameter integer REPLICATE = 1,  // a packed table write also fills the other thirds
    parameter integer LANE_W = 7,
    parameter integer VAL_W = 10,
    parameter integer DATA_W = 400
) (
    input  wire                   clk,
    input  wire                   prs_tbl_tw_valid,
    input  wire [     LANE_W-1:0] prs_tbl_tw_lane,
    input  wire                   prs_tbl_tw_rep,
    input  wire [     DATA_W-1:0] prs_tbl_tw_data,
    input  wire                   prs_lut_load,
    input  wire [    LANES*3-1:0] prs_lut_low_s3,
    input  wire [      LANES-1:0] prs_lut_low_neg_s3,
    input  wire [    LANES*3-1:0] prs_lut_high_s3,
    input  wire [      LANES-1:0] prs_lut_high_neg_s3,
    output reg  [LANES*VAL_W-1:0] prs_lut_lookup_s4
);

  localparam integer THIRD = LANES / 3;
  localparam integer PAIR_W = 4 * VAL_W;

  // PAIR ENTRIES
  // Entries 1 to 4 hold the low trit pair alone and entries 9, 18, 27 and 36
  // the high pair alone. Every other entry is the sum of one of each, so
  // only these eight are kept.
  /* verilator lint_off UNUSEDSIGNAL */  // the other 32 entries are sums of these
  wire [  DATA_W-1:0] write_data = prs_tbl_tw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*PAIR_W-1:0] pair_data;

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_pair_entry
      assign pair_data[slot*VAL_W+:VAL_W] = write_data[slot*VAL_W+:VAL_W];
      assign pair_data[PAIR_W+slot*VAL_W+:VAL_W] = write_data[(9*(slot+1)-1)*VAL_W+:VAL_W];
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer BASE = lane % THIRD;
      localparam [LANE_W-1:0] SELF_LANE = lane;
      localparam [LANE_W-1:0] BASE_LANE = BASE[LANE_W-1:0];

      // SPARE TABLE
      // The builder writes a lane whole, so the flops load on a gated clock
      // and need no enable mux. A replicated write also lands in the same
      // lane of the other two thirds. Quarter tables are never replicated.
      wire hit_lane = (prs_tbl_tw_lane == SELF_LANE)
          || ((REPLICATE != 0) && prs_tbl_tw_rep && (prs_tbl_tw_lane == BASE_LANE));
      wire spare_gclk;
      reg [2*PAIR_W-1:0] spare_q;

      prs_clk_gate u_spare_gate (
          .clk (clk),
          .en  (prs_tbl_tw_valid && hit_lane),
          .gclk(spare_gclk)
      );

      always @(posedge spare_gclk) begin
        spare_q <= pair_data;
      end

      // READ TABLE
      wire read_gclk;
      reg [2*PAIR_W-1:0] read_q;

      prs_clk_gate u_read_gate (
          .clk (clk),
          .en  (prs_lut_load),
          .gclk(read_gclk)
      );

      always @(posedge read_gclk) begin
        read_q <= spare_q;
      end

      // LOOKUP
      // Magnitude 0 is the constant zero and selects nothing. The two pair
      // values add to the full entry of the group.
      wire [2:0] low_index = prs_lut_low_s3[lane*3+:3];
      wire [2:0] high_index = prs_lut_high_s3[lane*3+:3];
      reg [VAL_W-1:0] low_entry;
      reg [VAL_W-1:0] high_entry;
      integer item;

      always @(*) begin
        low_entry  = {VAL_W{1'b0}};
        high_entry = {VAL_W{1'b0}};
        for (item = 0; item < 4; item = item + 1) begin
          low_entry = low_entry
              | ({VAL_W{low_index == item[2:0] + 3'd1}} & read_q[item*VAL_W+:VAL_W]);
          high_entry = high_entry
              | ({VAL_W{high_index == item[2:0] + 3'd1}} & read_q[PAIR_W+item*VAL_W+:VAL_W]);
        end
      end

      wire [VAL_W-1:0] low_term = prs_lut_low_neg_s3[lane] ? -low_entry : low_entry;
      wire [VAL_W-1:0] high_term = prs_lut_high_neg_s3[lane] ? -high_entry : high_entry;

      always @(posedge clk) begin
        prs_lut_lookup_s4[lane*VAL_W+:VAL_W] <= low_term + high_term;
      end
    end
  endgenerate

endmodule
