// Single-port RAM whose read data holds the last word read until the next read.
module prs_ram_sp_keep #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // RAM
  wire [WIDTH-1:0] ram_rdata;

  prs_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(ram_rdata)
  );

  // READ FLAG
  reg fresh;  // read in the cycle before

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= 1'b0;
    end else begin
      fresh <= ce && !we;
    end
  end

  // KEPT WORD
  // The macro's read port is defined only in the cycle after a read, so the
  // word is passed straight through then and taken from its copy after.
  wire [WIDTH-1:0] kept;

  prs_gated_reg #(
      .WIDTH(WIDTH)
  ) u_keep (
      .clk (clk),
      .load(fresh),
      .d   (ram_rdata),
      .q   (kept)
  );

  assign rdata = fresh ? ram_rdata : kept;

endmodule
