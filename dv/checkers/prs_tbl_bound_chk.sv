// Bound checker of the table builder's activations and pair sums.
module prs_tbl_bound_chk #(
    parameter integer VAL_W  = 10,
    parameter integer PAIR_N = 14   // pair sums built, both pairs
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    prs_tbl_group_valid_s4,
    input wire [            31:0] prs_tbl_q_s4,
    input wire                    prs_tbl_valid_s5,
    input wire [PAIR_N*VAL_W-1:0] prs_tbl_pair_s5
);

  localparam integer Q_MAX = 127;
  localparam integer PAIR_MAX = 2 * Q_MAX;

  function automatic bit q_fit(input logic [31:0] q);
    for (int j = 0; j < 4; j++) begin
      if (q[8*j+:8] == 8'h80) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit pairs_fit(input logic [PAIR_N*VAL_W-1:0] pairs);
    logic signed [VAL_W-1:0] value;
    for (int code = 0; code < PAIR_N; code++) begin
      value = pairs[code*VAL_W+:VAL_W];
      if (int'(value) > PAIR_MAX || int'(value) < -PAIR_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ACTIVATIONS
  // The quantizer never makes -128, which is the only code past |q| = 127.
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prs_tbl_group_valid_s4 |-> q_fit(
      prs_tbl_q_s4
  ));

  // PAIR SUMS
  a_pair_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_tbl_valid_s5 |-> pairs_fit(
      prs_tbl_pair_s5
  ));

endmodule

bind prs_tbl prs_tbl_bound_chk #(
    .VAL_W (PRS_TBL_VAL_W),
    .PAIR_N(14)
) u_prs_tbl_bound_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .prs_tbl_group_valid_s4(prs_tbl_group_valid_s4),
    .prs_tbl_q_s4          (prs_tbl_chunk_s4[31:0]),
    .prs_tbl_valid_s5      (prs_tbl_valid_s5),
    .prs_tbl_pair_s5       (u_entries.prs_tbl_pair_s5)
);
