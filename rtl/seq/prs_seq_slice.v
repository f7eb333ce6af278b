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
    output wire [WIDTH-1:0] out_data
);

  reg              alive;  // no transfer is taken in reset
  reg              skid_valid;
  wire [WIDTH-1:0] skid_data;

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

  prs_gated_reg #(
      .WIDTH(WIDTH)
  ) u_out (
      .clk (clk),
      .load(out_load),
      .d   (skid_valid ? skid_data : in_data),
      .q   (out_data)
  );

  prs_gated_reg #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk (clk),
      .load(skid_load),
      .d   (in_data),
      .q   (skid_data)
  );

endmodule
