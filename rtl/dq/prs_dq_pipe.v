// Fixed delay line, with an optional reset for control bits.
module prs_dq_pipe #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1,
    parameter integer RESET = 0
) (
    input  wire             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst_n,    // data lines are not reset
    input  wire             clear,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] stage[0:DEPTH-1];

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_stage
      wire [WIDTH-1:0] prev = (i == 0) ? in_data : stage[(i==0)?0 : i-1];
      if (RESET != 0) begin : g_rst
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage[i] <= {WIDTH{1'b0}};
          end else if (clear) begin
            stage[i] <= {WIDTH{1'b0}};
          end else begin
            stage[i] <= prev;
          end
        end
      end else begin : g_data
        always @(posedge clk) begin
          stage[i] <= prev;
        end
      end
    end
  endgenerate

  assign out_data = stage[DEPTH-1];

endmodule
