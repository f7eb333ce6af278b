// Output buffer of two row blocks, gathering results into words of sixteen rows.
module prs_dq_obuf #(
    parameter integer SPANS = 3
) (
    clk,
    rst_n,
    clear,
    res_valid,
    res_end,
    res_half,
    res_token,
    res_row,
    res_mask,
    res_value,
    rd_en,
    rd_addr,
    rd_grant,
    rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = PRS_DQ_OBUF_W;
  localparam integer ADDR_W = 8;
  localparam integer ROWS_PER_WORD = PRS_DQ_OBUF_ROWS;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;
  // results
  input wire res_valid;
  input wire res_end;
  input wire res_half;
  input wire [2:0] res_token;
  input wire [7:0] res_row;
  input wire [SPANS-1:0] res_mask;
  input wire [SPANS*PRS_DQ_BF16_W-1:0] res_value;
  // reads for the write-back, data one cycle after a grant and held until the next
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire rd_grant;
  output wire [WORD_W-1:0] rd_data;

  // LANE ADDRESSES
  // Lane j carries row res_row + j, so the lanes of one result span at
  // most two words.
  wire [8:0] lane_row[0:SPANS-1];
  wire [ADDR_W-1:0] lane_addr[0:SPANS-1];
  reg [ADDR_W-1:0] top_addr;

  genvar j;
  generate
    for (j = 0; j < SPANS; j = j + 1) begin : g_lane
      assign lane_row[j]  = {1'b0, res_row} + j[8:0];
      assign lane_addr[j] = {res_half, res_token, lane_row[j][7:4]};
    end
  endgenerate

  integer top;
  always @(*) begin
    top_addr = lane_addr[0];
    for (top = 1; top < SPANS; top = top + 1) begin
      if (res_mask[top]) begin
        top_addr = lane_addr[top];
      end
    end
  end

  // GATHER
  reg gather_valid;
  reg [ADDR_W-1:0] gather_addr;
  wire [WORD_W-1:0] gather_data;

  wire data_in = res_valid & ~res_end & (res_mask != {SPANS{1'b0}});
  wire move_on = data_in & gather_valid & (gather_addr != top_addr);
  wire flush = res_valid & res_end & gather_valid;

  reg [WORD_W-1:0] old_merged;
  reg [WORD_W-1:0] new_merged;
  integer lane;
  integer slot;
  always @(*) begin
    old_merged = gather_data;
    new_merged = move_on ? {WORD_W{1'b0}} : gather_data;
    for (lane = 0; lane < SPANS; lane = lane + 1) begin
      for (slot = 0; slot < ROWS_PER_WORD; slot = slot + 1) begin
        if (res_mask[lane] && lane_row[lane][3:0] == slot[3:0]) begin
          if (lane_addr[lane] == gather_addr) begin
            old_merged[slot*16+:16] = res_value[lane*16+:16];
          end
          if (lane_addr[lane] == top_addr) begin
            new_merged[slot*16+:16] = res_value[lane*16+:16];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
      gather_addr  <= {ADDR_W{1'b0}};
    end else if (clear) begin
      gather_valid <= 1'b0;
    end else if (res_valid && res_end) begin
      gather_valid <= 1'b0;
    end else if (data_in) begin
      gather_valid <= 1'b1;
      gather_addr  <= top_addr;
    end
  end

  prs_gated_reg #(
      .WIDTH(WORD_W)
  ) u_gather_reg (
      .clk (clk),
      .load(data_in),
      .d   (new_merged),
      .q   (gather_data)
  );

  // RAM PORT
  // Gathered words win the port, because the datapath never stalls.
  wire wr = move_on | flush;
  assign rd_grant = rd_en & ~wr;

  prs_ram_sp_keep #(
      .DEPTH (256),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (wr | rd_en),
      .we   (wr),
      .addr (wr ? gather_addr : rd_addr),
      .wdata(flush ? gather_data : old_merged),
      .rdata(rd_data)
  );

endmodule
