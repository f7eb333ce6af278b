// Simulation model of the ASAP7 fakeram7_256x256 single-port macro for gate-level runs.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam integer WORDS = 256;

  reg [255:0] mem[0:WORDS-1];
  integer word;

  always @(posedge clk) begin
    rd_out <= {256{1'bx}};

    // ACCESS
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      // UNKNOWN CONTROL
      // A write may have happened, so every word it could have reached
      // becomes X. A read with an unknown enable leaves the array alone.
      if (we_in !== 1'b0 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= {256{1'bx}};
      end else if (we_in !== 1'b0) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {256{1'bx}};
        end
      end
    end
  end

endmodule
