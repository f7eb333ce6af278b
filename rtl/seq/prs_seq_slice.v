// Two-entry register slice with a registered ready.
module prs_seq_slice #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg             alive;  // no transfer is taken in reset
  reg             skid_valid;
  reg [WIDTH-1:0] skid_data;

  assign in_ready = alive && !skid_valid;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive      <= 1'b0;
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (!out_valid || out_ready) begin
        out_valid  <= skid_valid || (in_valid && in_ready);
        skid_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // DATA
  // Both registers load whole on gated clocks, so their flops need no enable
  // mux. The output register loads only when a beat moves into it.
  wire take = in_valid && in_ready;
  wire out_load = (!out_valid || out_ready) && (skid_valid || take);
  wire skid_load = out_valid && !out_ready && take;
  wire out_clk;
  wire skid_clk;

  prs_clk_gate u_out_gate (
      .clk (clk),
      .en  (out_load),
      .gclk(out_clk)
  );

  prs_clk_gate u_skid_gate (
      .clk (clk),
      .en  (skid_load),
      .gclk(skid_clk)
  );

  always @(posedge out_clk) begin
    out_data <= skid_valid ? skid_data : in_data;
  end

  always @(posedge skid_clk) begin
    skid_data <= in_data;
  end

endmodule
