// Small FIFO of gated registers with one-hot pointers.
module prs_gated_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 2,
    parameter integer COUNT_W = 2,
    parameter integer PRELOAD = 0   // 0 on a push, 1 while not full, 2 on every cycle
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output reg                valid,
    output reg  [COUNT_W-1:0] count,
    output reg  [  WIDTH-1:0] head
);

  localparam [DEPTH-1:0] FIRST = {{(DEPTH - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  // POINTERS
  reg [DEPTH-1:0] write_sel;
  reg [DEPTH-1:0] read_sel;

  wire [DEPTH-1:0] write_turned;
  wire [DEPTH-1:0] read_turned;

  generate
    if (DEPTH == 1) begin : g_single
      assign write_turned = write_sel;
      assign read_turned  = read_sel;
    end else begin : g_turn
      assign write_turned = {write_sel[DEPTH-2:0], write_sel[DEPTH-1]};
      assign read_turned  = {read_sel[DEPTH-2:0], read_sel[DEPTH-1]};
    end
  endgenerate

  wire [COUNT_W-1:0] count_next = count + {{(COUNT_W - 1) {1'b0}}, push}
      - {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel <= FIRST;
      read_sel  <= FIRST;
      count     <= {COUNT_W{1'b0}};
      valid     <= 1'b0;
    end else if (clear) begin
      write_sel <= FIRST;
      read_sel  <= FIRST;
      count     <= {COUNT_W{1'b0}};
      valid     <= 1'b0;
    end else begin
      if (push) begin
        write_sel <= write_turned;
      end
      if (pop) begin
        read_sel <= read_turned;
      end
      count <= count_next;
      valid <= (count_next != {COUNT_W{1'b0}});
    end
  end

  // ENTRY LOADS
  // With PRELOAD set the free entry at the write pointer loads whether or not
  // a push comes, so its clock gate enable is taken from flops alone. Mode 2
  // also loads a full FIFO's head, so the user must pop a full FIFO at once.
  wire [DEPTH-1:0] load = (PRELOAD == 0) ? (write_sel & {DEPTH{push}})
      : (PRELOAD == 1) ? (write_sel & {DEPTH{count != FULL}}) : write_sel;

  // ENTRIES
  wire [DEPTH*WIDTH-1:0] entries;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      prs_gated_reg #(
          .WIDTH(WIDTH)
      ) u_entry (
          .clk (clk),
          .load(load[entry]),
          .d   (push_data),
          .q   (entries[entry*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // HEAD
  integer index;

  always @(*) begin
    head = {WIDTH{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      head = head | (entries[index*WIDTH+:WIDTH] & {WIDTH{read_sel[index]}});
    end
  end

endmodule
