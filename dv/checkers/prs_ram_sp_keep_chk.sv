// Bound checker of the single-port RAM that keeps its last read word.
module prs_ram_sp_keep_chk #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              ce,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata,
    input wire [ WIDTH-1:0] rdata
);

  // SHADOW MEMORY
  // Words written since reset, kept apart from the RAM model so that a read
  // port used outside its defined cycle shows up as a wrong word.
  reg [WIDTH-1:0] shadow[0:DEPTH-1];
  reg [DEPTH-1:0] written;
  reg [WIDTH-1:0] expected;  // word at the last read address when it was read
  reg expected_known;

  // The shadow and the disable iff sample rst_n on the clock, which the
  // design flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  always @(posedge clk) begin
    if (rst_n && ce && we) begin
      shadow[addr] <= wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= {DEPTH{1'b0}};
      expected_known <= 1'b0;
    end else if (ce) begin
      if (we) begin
        written[addr] <= 1'b1;
      end else begin
        expected_known <= written[addr];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ce && !we) begin
      expected <= shadow[addr];
    end
  end

  // READ DATA
  // The output holds the last word read, as it stood at that read, through
  // later writes and idle cycles until the next read.
  a_keeps_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) expected_known |-> (rdata == expected));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind prs_ram_sp_keep prs_ram_sp_keep_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_prs_ram_sp_keep_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
