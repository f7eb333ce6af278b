// Integrated clock gate wrapper.
module prs_clk_gate (
    input  wire clk,
    input  wire en,
    output wire gclk
);

`ifdef PRS_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK(clk),
      .ENA(en),
      .SE (1'b0),
      .GCLK(gclk)
  );
`else
  // LATCH MODEL
  // A falling-edge flop stands in for the transparent-low latch, so the
  // enable is stable for the whole high phase.
  reg en_latched;

  always @(negedge clk) begin
    en_latched <= en;
  end

  assign gclk = clk & en_latched;
`endif

endmodule
