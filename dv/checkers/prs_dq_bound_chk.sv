// Bound checker of the integer stages of a span product.
module prs_dq_bound_chk #(
    parameter integer ACC_W  = 32,
    parameter integer FRAC_W = 0
) (
    input wire               clk,
    input wire [  ACC_W-1:0] value,
    input wire [  ACC_W-1:0] mag_s1,
    input wire [ACC_W+8-1:0] prod_s2
);

  localparam longint Q_MAX = 127;
  localparam longint SLICE_RESIDUALS = 4 * 448 * Q_MAX;
  localparam longint ROW_MAX_D = 32768 * Q_MAX;
  localparam longint ROW_MAX_R = (3 * 32768 * Q_MAX + 86 * SLICE_RESIDUALS) * (longint'(1) << FRAC_W);
  localparam longint ROW_MAX = (FRAC_W != 0) ? ROW_MAX_R : ROW_MAX_D;
  localparam longint SIGNIFICAND_MAX = 255;

  // The product has no valid, so each stage is checked whenever the span it
  // came from was in range. The span itself is checked by the top-level bound
  // checker, because the unit testbench drives spans past the bound.
  wire value_fits = (longint'($signed(value)) <= ROW_MAX) && (longint'($signed(value)) >= -ROW_MAX);
  wire mag_fits = longint'(mag_s1) <= ROW_MAX;
  wire prod_fits = longint'(prod_s2) <= ROW_MAX * SIGNIFICAND_MAX;

  // Warm-up flags start clear, so no stage is judged on a value before time zero.
  reg value_fit_s1;
  reg mag_fit_s2;

  initial begin
    value_fit_s1 = 1'b0;
    mag_fit_s2   = 1'b0;
  end

  always @(posedge clk) begin
    value_fit_s1 <= value_fits;
    mag_fit_s2   <= mag_fits;
  end

  a_mag_bound :
  assert property (@(posedge clk) disable iff ($time == 0) value_fit_s1 |-> mag_fits);

  a_prod_bound :
  assert property (@(posedge clk) disable iff ($time == 0) mag_fit_s2 |-> prod_fits);

endmodule

bind prs_dq_imul prs_dq_bound_chk #(
    .ACC_W (ACC_W),
    .FRAC_W(FRAC_W)
) u_prs_dq_bound_chk (
    .clk    (clk),
    .value  (value),
    .mag_s1 (mag_s1),
    .prod_s2(prod_s2)
);
