// Bound checker of the correction unit's slice sums, offset terms and residual terms.
module prs_cor_bound_chk #(
    parameter integer ACC_W  = 40,
    parameter integer TSUM_W = 24,
    parameter integer GSUM_W = 16
) (
    input wire                clk,
    input wire                rst_n,
    // slice values and their sums
    input wire                prs_tbl_qs_valid,
    input wire [       255:0] prs_tbl_qs_data,
    input wire                sum_valid_s1,
    input wire [        43:0] eights_s1,
    input wire                sum_valid_s2,
    input wire [        13:0] chunk_sum_s2,
    input wire [         1:0] full,
    input wire [3*GSUM_W-1:0] gsum0,
    input wire [3*GSUM_W-1:0] gsum1,
    // pass operands
    input wire                pass_start,
    input wire                rd_group,
    input wire [3*TSUM_W-1:0] pass_mult,
    // terms
    input wire                valid_s2,
    input wire [         6:3] valid_q,
    input wire [        35:0] sq_s2,
    input wire [    4*13-1:0] product_s3,
    input wire [    4*27-1:0] term_s3,
    input wire [    3*32-1:0] ofs_prod_s3,
    input wire [    6*28-1:0] pair_s4,
    input wire [    3*29-1:0] quad_s5,
    input wire [ 3*ACC_W-1:0] sum_s6
);

  localparam longint Q_MAX = 127;
  localparam longint EIGHT_MAX = 8 * Q_MAX;
  localparam longint CHUNK_MAX = 32 * Q_MAX;
  localparam longint GROUP_MAX = 128 * Q_MAX;
  localparam longint TOKEN_MAX = 32768 * Q_MAX;
  localparam longint OFS_MAX = 128;  // -2 in units of 2^-6
  localparam longint PRODUCT_MAX = Q_MAX * 15;  // significand 1.111 in units of 2^-3
  localparam longint TERM_MAX = Q_MAX * 448 * 512;  // units of 2^-9
  localparam longint OFS_PROD_MAX = OFS_MAX * TOKEN_MAX;  // units of 2^-6
  // four residual terms and an offset term in units of 2^-9
  localparam longint ENTRY_MAX = 4 * TERM_MAX + OFS_PROD_MAX * 8;

  function automatic bit bounded(input longint number, input longint bound);
    return (number <= bound) && (number >= -bound);
  endfunction

  function automatic bit q_fit(input logic [255:0] q);
    for (int lane = 0; lane < 32; lane++) begin
      if (q[8*lane+:8] == 8'h80) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit eights_fit(input logic [43:0] sums);
    for (int part = 0; part < 4; part++) begin
      if (!bounded(longint'($signed(sums[part*11+:11])), EIGHT_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit gsums_fit(input logic [3*GSUM_W-1:0] sums);
    for (int group = 0; group < 3; group++) begin
      if (!bounded(longint'($signed(sums[group*GSUM_W+:GSUM_W])), GROUP_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit mults_fit(input logic [3*TSUM_W-1:0] mults, input logic group);
    for (int third = 0; third < 3; third++) begin
      if (!bounded(longint'($signed(mults[third*TSUM_W+:TSUM_W])), group ? GROUP_MAX : TOKEN_MAX))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // SLICE VALUES AND SUMS
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_tbl_qs_valid |-> q_fit(
      prs_tbl_qs_data
  ));

  a_eight_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid_s1 |-> eights_fit(
      eights_s1
  ));

  a_chunk_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid_s2 |-> bounded(
      longint'($signed(chunk_sum_s2)), CHUNK_MAX
  ));

  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (!full[0] || gsums_fit(
      gsum0
  )) && (!full[1] || gsums_fit(
      gsum1
  )));

  a_mult_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pass_start |-> mults_fit(
      pass_mult, rd_group
  ));

  // RESIDUAL AND OFFSET TERMS
  genvar e;
  genvar j;
  generate
    for (e = 0; e < 4; e = e + 1) begin : g_entry
      a_signed_q_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_s2 |-> bounded(
          longint'($signed(sq_s2[e*9+:9])), Q_MAX
      ));

      a_product_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[3] |-> bounded(
          longint'($signed(product_s3[e*13+:13])), PRODUCT_MAX
      ));

      a_term_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[3] |-> bounded(
          longint'($signed(term_s3[e*27+:27])), TERM_MAX
      ));
    end

    for (j = 0; j < 3; j = j + 1) begin : g_third
      a_offset_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[3] |-> bounded(
          longint'($signed(ofs_prod_s3[j*32+:32])), OFS_PROD_MAX
      ));

      a_pair_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[4] |-> bounded(
          longint'($signed(pair_s4[2*j*28+:28])), 2 * TERM_MAX
      ) && bounded(
          longint'($signed(pair_s4[(2*j+1)*28+:28])), 2 * TERM_MAX
      ));

      a_quad_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[5] |-> bounded(
          longint'($signed(quad_s5[j*29+:29])), 4 * TERM_MAX
      ));

      a_entry_bound :
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid_q[6] |-> bounded(
          longint'($signed(sum_s6[j*ACC_W+:ACC_W])), ENTRY_MAX
      ));
    end
  endgenerate

endmodule

bind prs_cor prs_cor_bound_chk #(
    .ACC_W (ACC_W),
    .TSUM_W(TSUM_W),
    .GSUM_W(GSUM_W)
) u_prs_cor_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .prs_tbl_qs_valid(prs_tbl_qs_valid),
    .prs_tbl_qs_data(prs_tbl_qs_data),
    .sum_valid_s1(u_slice.sum_valid_s1),
    .eights_s1(u_slice.eights_s1),
    .sum_valid_s2(u_slice.sum_valid_s2),
    .chunk_sum_s2(u_slice.chunk_sum_s2),
    .full(u_slice.full),
    .gsum0(u_slice.gsum0),
    .gsum1(u_slice.gsum1),
    .pass_start(pass_start),
    .rd_group(rd_group),
    .pass_mult(pass_mult),
    .valid_s2(valid_s2),
    .valid_q(valid_q),
    .sq_s2(u_math.sq_s2),
    .product_s3({
      u_math.g_term[3].product,
      u_math.g_term[2].product,
      u_math.g_term[1].product,
      u_math.g_term[0].product
    }),
    .term_s3(u_math.term_s3),
    .ofs_prod_s3(u_math.ofs_prod_s3),
    .pair_s4(u_math.pair_s4),
    .quad_s5(u_math.quad_s5),
    .sum_s6(u_math.sum_s6)
);
