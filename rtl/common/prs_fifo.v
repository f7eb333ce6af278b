// Flop FIFO with a synchronous clear and outputs decoded from its pointers and count.
module prs_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [CNT_W-1:0] count
);

  function integer clog2;
    input integer value;
    integer shifted;
    begin
      clog2 = 0;
      for (shifted = value - 1; shifted > 0; shifted = shifted >> 1) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam integer PTR_W = (DEPTH > 1) ? clog2(DEPTH) : 1;

  // STORAGE
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [CNT_W-1:0] rd_ptr;
  reg [CNT_W-1:0] wr_ptr;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count != DEPTH[CNT_W-1:0]);
  assign out_valid = (count != {CNT_W{1'b0}});
  assign out_data  = mem[rd_ptr[PTR_W-1:0]];

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {CNT_W{1'b0}};
      wr_ptr <= {CNT_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else if (clear) begin
      rd_ptr <= {CNT_W{1'b0}};
      wr_ptr <= {CNT_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == DEPTH[CNT_W-1:0] - 1'b1) ? {CNT_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == DEPTH[CNT_W-1:0] - 1'b1) ? {CNT_W{1'b0}} : rd_ptr + 1'b1;
      end
      count <= count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // DATA
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr[PTR_W-1:0]] <= in_data;
    end
  end

endmodule
