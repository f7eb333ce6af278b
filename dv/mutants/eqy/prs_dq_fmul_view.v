// Product of two internal floats as dequantize reads it, rounded to BF16.
module prs_dq_fmul_view (
    input  wire        clk,
    input  wire [36:0] a,
    input  wire [36:0] b,
    output wire [15:0] bf16
);

  wire [36:0] prod;

  prs_dq_fmul u_fmul (
      .clk (clk),
      .a   (a),
      .b   (b),
      .prod(prod)
  );

  prs_dq_bf16 u_bf16 (
      .clk  (clk),
      .value(prod),
      .bf16 (bf16)
  );

endmodule
