// Register that loads on its own gated clock instead of through an enable mux.
module prs_gated_reg #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             load,
    input  wire [WIDTH-1:0] d,
    output reg  [WIDTH-1:0] q
);

`ifdef PRS_FORMAL
  // Proofs have a single clock, so they see a flop with an enable.
  always @(posedge clk) begin
    if (load) begin
      q <= d;
    end
  end
`else
  wire gclk;

  prs_clk_gate u_gate (
      .clk (clk),
      .en  (load),
      .gclk(gclk)
  );

  always @(posedge gclk) begin
    q <= d;
  end
`endif

endmodule
