// Beat buffer of one or two entries on gated clocks.
module prs_dec_beat_buf #(
    parameter integer DEPTH = 2,
    parameter integer WIDTH = 512
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output reg [1:0] count;

  localparam [1:0] FULL = DEPTH[1:0];

  reg  wr_ptr;
  reg  rd_ptr;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count != FULL);
  assign out_valid = (count != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= 1'b0;
      rd_ptr <= 1'b0;
      count  <= 2'd0;
    end else if (clear) begin
      wr_ptr <= 1'b0;
      rd_ptr <= 1'b0;
      count  <= 2'd0;
    end else begin
      if (push && (DEPTH > 1)) begin
        wr_ptr <= !wr_ptr;
      end
      if (pop && (DEPTH > 1)) begin
        rd_ptr <= !rd_ptr;
      end
      count <= count + {1'b0, push} - {1'b0, pop};
    end
  end

  // ENTRIES
  // The free entry under the write pointer loads the input on every cycle, so
  // its clock enable comes from registers only and the entry holds the beat
  // that was pushed.
  wire [WIDTH-1:0] entry[0:DEPTH-1];

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      prs_gated_reg #(
          .WIDTH(WIDTH)
      ) u_data (
          .clk (clk),
          .load((wr_ptr == e[0]) && (count != FULL)),
          .d   (in_data),
          .q   (entry[e])
      );
    end
  endgenerate

  assign out_data = entry[(DEPTH>1)?rd_ptr : 1'b0];

endmodule
