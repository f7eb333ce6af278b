// Adder tree of one lane third: carry-save reduction, then one carry-propagate add.
module prs_lut_tree #(
    parameter integer COUNT = 32,
    parameter integer IN_W  = 10,
    parameter integer SUM_W = 15
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] prs_lut_lookup_s4,
    output reg  [     SUM_W-1:0] prs_lut_third_s6
);

  // LAYER SIZES
  // A 3:2 layer turns every three operands into two and passes the rest.
  function integer operands_at;
    input integer layer;
    integer n;
    integer i;
    begin
      n = COUNT;
      for (i = 0; i < layer; i = i + 1) begin
        n = (n / 3) * 2 + (n % 3);
      end
      operands_at = n;
    end
  endfunction

  function integer layer_count;
    input integer operands;
    integer n;
    integer layers;
    begin
      n = operands;
      layers = 0;
      while (n > 2) begin
        n = (n / 3) * 2 + (n % 3);
        layers = layers + 1;
      end
      layer_count = layers;
    end
  endfunction

  localparam integer LAYERS = layer_count(COUNT);

  // CARRY-SAVE LAYERS
  // Every operand is kept at SUM_W bits. The sum of a third fits SUM_W bits
  // signed, so wrapping in the carries cannot change the result.
  genvar layer;
  genvar k;
  generate
    for (layer = 0; layer <= LAYERS; layer = layer + 1) begin : g_layer
      localparam integer N = operands_at(layer);
      wire [N*SUM_W-1:0] operands;

      if (layer == 0) begin : g_inputs
        for (k = 0; k < COUNT; k = k + 1) begin : g_extend
          assign operands[k*SUM_W+:SUM_W] = {
            {(SUM_W - IN_W) {prs_lut_lookup_s4[k*IN_W+IN_W-1]}}, prs_lut_lookup_s4[k*IN_W+:IN_W]
          };
        end
      end else begin : g_reduce
        localparam integer PREV_N = operands_at(layer - 1);
        localparam integer TRIPLES = PREV_N / 3;
        for (k = 0; k < N; k = k + 1) begin : g_operand
          if (k < 2 * TRIPLES) begin : g_compress
            localparam integer A = 3 * (k / 2);
            if (k % 2 == 0) begin : g_sum
              assign operands[k*SUM_W+:SUM_W] = g_layer[layer-1].operands[A*SUM_W+:SUM_W]
                  ^ g_layer[layer-1].operands[(A+1)*SUM_W+:SUM_W]
                  ^ g_layer[layer-1].operands[(A+2)*SUM_W+:SUM_W];
            end else begin : g_carry
              // The carry out of the top bit is dropped with the wrap.
              wire [SUM_W-2:0] in_a = g_layer[layer-1].operands[A*SUM_W+:SUM_W-1];
              wire [SUM_W-2:0] in_b = g_layer[layer-1].operands[(A+1)*SUM_W+:SUM_W-1];
              wire [SUM_W-2:0] in_c = g_layer[layer-1].operands[(A+2)*SUM_W+:SUM_W-1];
              assign operands[k*SUM_W+:SUM_W] = {
                (in_a & in_b) | (in_a & in_c) | (in_b & in_c), 1'b0
              };
            end
          end else begin : g_pass
            assign operands[k*SUM_W+:SUM_W] =
                g_layer[layer-1].operands[(3*TRIPLES+k-2*TRIPLES)*SUM_W+:SUM_W];
          end
        end
      end
    end
  endgenerate

  // CARRY-SAVE PAIR
  reg [SUM_W-1:0] prs_lut_sum_s5;
  reg [SUM_W-1:0] prs_lut_carry_s5;

  always @(posedge clk) begin
    prs_lut_sum_s5   <= g_layer[LAYERS].operands[0+:SUM_W];
    prs_lut_carry_s5 <= g_layer[LAYERS].operands[SUM_W+:SUM_W];
  end

  // CARRY-PROPAGATE
  always @(posedge clk) begin
    prs_lut_third_s6 <= prs_lut_sum_s5 + prs_lut_carry_s5;
  end

endmodule
