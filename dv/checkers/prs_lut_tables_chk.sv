// Bound checker of the table load: spare and read copies of the lookup tables.
module prs_lut_tables_chk #(
    parameter integer DATA_W = 400
) (
    input wire              clk,
    input wire              rst_n,
    input wire              prs_tbl_tw_valid,
    input wire              prs_tbl_tdone,
    input wire              prs_lut_load,
    input wire              spare_full,
    input wire              read_free,
    input wire              last_read,
    input wire              lookup_valid,
    input wire [DATA_W-1:0] first_spare,
    input wire [DATA_W-1:0] first_read,
    input wire [DATA_W-1:0] last_spare,
    input wire [DATA_W-1:0] last_read_copy
);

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

  // COPY
  // The read copy takes the spare copy as it was before the edge, also when
  // a table write lands in the spare copy at the same edge.
  a_first_lane_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_lut_load |=> (first_read == $past(first_spare)));

  a_last_lane_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
      prs_lut_load |=> (last_read_copy == $past(last_spare)));

  c_load_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && prs_tbl_tw_valid);

  c_load_at_last_read :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && last_read);

  c_load_after_tdone :
  cover property (@(posedge clk) disable iff (!rst_n) prs_lut_load && read_free);

endmodule

bind prs_lut prs_lut_tables_chk #(
    .DATA_W(PRS_TBL_DATA_W)
) u_prs_lut_tables_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .prs_tbl_tw_valid(prs_tbl_tw_valid),
    .prs_tbl_tdone   (prs_tbl_tdone),
    .prs_lut_load    (prs_lut_load),
    .spare_full      (u_ctrl.spare_full),
    .read_free       (u_ctrl.read_free),
    .last_read       (u_ctrl.last_read),
    .lookup_valid    (u_ctrl.valid_q[3]),
    .first_spare     (u_tables.g_lane[0].spare_q),
    .first_read      (u_tables.g_lane[0].read_q),
    .last_spare      (u_tables.g_lane[LANES-1].spare_q),
    .last_read_copy  (u_tables.g_lane[LANES-1].read_q)
);
