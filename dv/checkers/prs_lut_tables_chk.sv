// Bound checker of the table load: table writes, spare and read copies, and every lane's lookup.
module prs_lut_tables_chk #(
    parameter integer LANES   = 96,
    parameter integer VAL_W   = 10,
    parameter integer DATA_W  = 400,
    parameter integer GROUP_W = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     prs_tbl_tw_valid,
    input wire [       DATA_W-1:0] prs_tbl_tw_data,
    input wire                     prs_tbl_tdone,
    input wire                     prs_lut_load,
    input wire                     spare_full,
    input wire                     read_free,
    input wire                     last_read,
    input wire                     lookup_valid,
    input wire                     result_valid,
    input wire [LANES*GROUP_W-1:0] prs_lut_used_s2,
    input wire [  LANES*VAL_W-1:0] prs_lut_lookup_s4
);

  // TABLE WRITES
  // Entry i is the sum of t_j * q_j over the trits of pattern 40 + i, so
  // every entry is the sum of its low pair's entry (1 to 4, mirrored) and its
  // high pair's entry (9, 18, 27 or 36), modulo the entry width. This checks
  // the builder's writes against the table layout of the interface.
  function automatic logic [VAL_W-1:0] entry_of(input logic [DATA_W-1:0] data, input int index);
    return data[(index-1)*VAL_W+:VAL_W];
  endfunction

  function automatic bit entries_add_up(input logic [DATA_W-1:0] data);
    int low_code, high_code, low, high;
    logic [VAL_W-1:0] low_term, high_term;
    for (int index = 1; index <= DATA_W / VAL_W; index++) begin
      low_code = (40 + index) % 9;
      high_code = (40 + index) / 9;
      low = (low_code % 3 - 1) + 3 * (low_code / 3 - 1);
      high = (high_code % 3 - 1) + 3 * (high_code / 3 - 1);
      low_term = '0;
      high_term = '0;
      if (low > 0) low_term = entry_of(data, low);
      if (low < 0) low_term = -entry_of(data, -low);
      if (high > 0) high_term = entry_of(data, 9 * high);
      if (entry_of(data, index) != VAL_W'(low_term + high_term)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_entries_add_up :
  assert property (@(posedge clk) disable iff (!rst_n) prs_tbl_tw_valid |-> entries_add_up(
      prs_tbl_tw_data
  ));

  // HANDSHAKE
  // A table that waits in the spare copy is never written over or joined by
  // the next one before it is loaded.
  a_write_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tw_valid |-> !spare_full || prs_lut_load);

  a_tdone_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_tbl_tdone |-> !spare_full || prs_lut_load);

  // A lane row reaches the lookup only after its pass's table was loaded.
  a_lookup_of_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !read_free);

  // LOOKUP
  // The expected lookup follows the interface's rule on v = sum of
  // (t_j + 1) * 3^j rather than the lane's signed offset: entry v - 40 above
  // 40, minus entry 40 - v below it, zero at 40.
  function automatic logic [VAL_W-1:0] lookup_of(input logic [GROUP_W-1:0] group,
                                                 input logic [DATA_W-1:0] table_data);
    int v, weight;
    v = 0;
    weight = 1;
    for (int trit = 0; trit < 4; trit++) begin
      if (!group[2*trit]) v = v + weight;
      else if (!group[2*trit+1]) v = v + 2 * weight;
      weight = weight * 3;
    end
    if (v > 40) return entry_of(table_data, v - 40);
    if (v < 40) return -entry_of(table_data, 40 - v);
    return '0;
  endfunction

  // COPY
  // The read copy takes the spare copy as it was before the edge, also when
  // a table write lands in the spare copy at the same edge. Every lane is
  // checked through the table instance of the array. The spare copy before
  // the edge is kept in a register here, because $past of these hierarchical
  // nets fired falsely under Verilator.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ DATA_W-1:0] spare = u_tables.g_lane[lane].spare_q;
      wire [ DATA_W-1:0] read = u_tables.g_lane[lane].read_q;
      wire [GROUP_W-1:0] group_s2 = prs_lut_used_s2[lane*GROUP_W+:GROUP_W];
      wire [  VAL_W-1:0] lookup_s4 = prs_lut_lookup_s4[lane*VAL_W+:VAL_W];
      reg                loaded;
      reg  [ DATA_W-1:0] spare_before;
      reg  [GROUP_W-1:0] group_s3;
      reg  [  VAL_W-1:0] expected_s4;

      always @(posedge clk) begin
        loaded       <= prs_lut_load;
        spare_before <= spare;
        group_s3     <= group_s2;
        expected_s4  <= lookup_of(group_s3, read);
      end

      a_lane_copied :
      assert property (@(posedge clk) disable iff (!rst_n) loaded |-> (read == spare_before));

      a_lane_lookup :
      assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> (lookup_s4 == expected_s4));
    end
  endgenerate

  c_load_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && prs_tbl_tw_valid);

  c_load_at_last_read :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && last_read);

  c_load_after_tdone :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && read_free);

endmodule

bind prs_lut prs_lut_tables_chk #(
    .LANES  (LANES),
    .VAL_W  (PRS_TBL_VAL_W),
    .DATA_W (PRS_TBL_DATA_W),
    .GROUP_W(PRS_GROUP_W)
) u_prs_lut_tables_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .prs_tbl_tw_valid (prs_tbl_tw_valid),
    .prs_tbl_tw_data  (prs_tbl_tw_data),
    .prs_tbl_tdone    (prs_tbl_tdone),
    .prs_lut_load     (prs_lut_load),
    .spare_full       (u_ctrl.spare_full),
    .read_free        (u_ctrl.read_free),
    .last_read        (u_ctrl.last_read),
    .lookup_valid     (u_ctrl.valid_q[3]),
    .result_valid     (u_ctrl.valid_q[4]),
    .prs_lut_used_s2  (prs_lut_used_s2),
    .prs_lut_lookup_s4(prs_lut_lookup_s4)
);
