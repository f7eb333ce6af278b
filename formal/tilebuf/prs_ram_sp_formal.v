// Single-port RAM model for proofs, read data defined only after a read.
module prs_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // The proof only addresses 2^ADDR_W words, fewer than DEPTH. The words sit
  // in one vector rather than an array, so the harness can name them.
  localparam integer WORDS = 1 << ADDR_W;

  reg [WORDS*WIDTH-1:0] words;
  reg [WIDTH-1:0] rdata_reg;
  reg read_q;

  // Left undriven on purpose: the proof flow makes it a free input, so the
  // read port shows any value on a cycle without a read.
  wire [WIDTH-1:0] garbage;

  always @(posedge clk) begin
    if (ce && we) begin
      words[addr*WIDTH+:WIDTH] <= wdata;
    end
    if (ce && !we) begin
      rdata_reg <= words[addr*WIDTH+:WIDTH];
    end
    read_q <= ce && !we;
  end

  assign rdata = read_q ? rdata_reg : garbage;

endmodule
