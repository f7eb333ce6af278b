// Bound checker of the quantized activations and the token sums.
module prs_act_bound_chk #(
    parameter integer VALUES    = 32,              // q values per beat
    parameter integer TSUM_W    = 24,
    parameter integer FOUR_W    = 10,
    parameter integer SIXTEEN_W = 12,
    parameter integer FOURS     = VALUES / 4,
    parameter integer SIXTEENS  = (FOURS + 3) / 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          prs_act_q_valid_s10,
    input wire [          8*VALUES-1:0] prs_act_q_s10,
    input wire [                   1:0] sum_valid,
    input wire [      FOURS*FOUR_W-1:0] prs_act_four_s11,
    input wire [SIXTEENS*SIXTEEN_W-1:0] prs_act_sixteen_s12,
    input wire [           SIXTEEN_W:0] beat_sum_s12,
    input wire [            TSUM_W-1:0] token_sum_s12,
    input wire [            TSUM_W-1:0] token_sum,
    input wire [         16*TSUM_W-1:0] prs_act_tsum,
    input wire [                  15:0] prs_act_tsum_done
);

  localparam longint Q_MAX = 127;
  localparam longint FOUR_MAX = 4 * Q_MAX;
  localparam integer SIXTEEN_VALUES = (VALUES < 16) ? VALUES : 16;  // values in one such sum
  localparam longint SIXTEEN_MAX = longint'(SIXTEEN_VALUES) * Q_MAX;
  localparam longint BEAT_MAX = longint'(VALUES) * Q_MAX;
  localparam longint TOKEN_MAX = 32768 * Q_MAX;

  function automatic bit bounded(input longint number, input longint bound);
    return (number <= bound) && (number >= -bound);
  endfunction

  function automatic bit q_fit(input logic [8*VALUES-1:0] q);
    for (int lane = 0; lane < VALUES; lane++) begin
      if (q[8*lane+:8] == 8'h80) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit fours_fit(input logic [FOURS*FOUR_W-1:0] sums);
    for (int part = 0; part < FOURS; part++) begin
      if (!bounded(longint'($signed(sums[part*FOUR_W+:FOUR_W])), FOUR_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit sixteens_fit(input logic [SIXTEENS*SIXTEEN_W-1:0] sums);
    for (int part = 0; part < SIXTEENS; part++) begin
      if (!bounded(longint'($signed(sums[part*SIXTEEN_W+:SIXTEEN_W])), SIXTEEN_MAX)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit tsums_fit(input logic [16*TSUM_W-1:0] sums, input logic [15:0] done);
    for (int entry = 0; entry < 16; entry++) begin
      if (done[entry] && !bounded(longint'($signed(sums[entry*TSUM_W+:TSUM_W])), TOKEN_MAX)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  reg token_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_loaded <= 1'b0;
    end else begin
      token_loaded <= sum_valid[1];
    end
  end

  // QUANTIZED VALUES
  a_q_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) prs_act_q_valid_s10 |-> q_fit(
      prs_act_q_s10
  ));

  // PARTIAL SUMS OF ONE BEAT
  a_four_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid[0] |-> fours_fit(
      prs_act_four_s11
  ));

  a_sixteen_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid[1] |-> sixteens_fit(
      prs_act_sixteen_s12
  ));

  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid[1] |-> bounded(
      longint'($signed(beat_sum_s12)), BEAT_MAX
  ));

  // TOKEN SUMS
  a_token_next_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) sum_valid[1] |-> bounded(
      longint'($signed(token_sum_s12)), TOKEN_MAX
  ));

  a_token_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) token_loaded |-> bounded(
      longint'($signed(token_sum)), TOKEN_MAX
  ));

  a_tsum_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) tsums_fit(
      prs_act_tsum, prs_act_tsum_done
  ));

endmodule

bind prs_act_quant prs_act_bound_chk #(
    .VALUES($bits(prs_act_q_s10) / 8)
) u_prs_act_bound_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .prs_act_q_valid_s10(prs_act_q_valid_s10),
    .prs_act_q_s10      (prs_act_q_s10),
    .sum_valid          (sum_valid),
    .prs_act_four_s11   (prs_act_four_s11),
    .prs_act_sixteen_s12(prs_act_sixteen_s12),
    .beat_sum_s12       (beat_sum_s12),
    .token_sum_s12      (token_sum_s12),
    .token_sum          (token_sum),
    .prs_act_tsum       (prs_act_tsum),
    .prs_act_tsum_done  (prs_act_tsum_done)
);
