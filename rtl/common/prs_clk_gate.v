// Integrated clock gate wrapper.
module prs_clk_gate (
    input  wire clk,
    input  wire en,
    output wire gclk
);

`ifdef PRS_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (1'b0),
      .GCLK(gclk)
  );
`else
  // LATCH MODEL
  // The enable passes while the clock is low and holds while it is high, as
  // in the library cell.
  reg en_latched;

  always @(*) begin
    if (!clk) begin
      en_latched = en;
    end
  end

  assign gclk = clk & en_latched;
`endif

endmodule
