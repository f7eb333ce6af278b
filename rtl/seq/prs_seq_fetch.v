// Ring fetch: one descriptor read at a time into the next free slot.
module prs_seq_fetch #(
    parameter integer ADDR_W = 40
) (
    input wire clk,
    input wire rst_n,

    // RING
    input  wire              enable,
    input  wire              halted,
    input  wire              hold,
    input  wire [ADDR_W-1:0] ring_base,
    input  wire [      15:0] ring_head,
    input  wire [      15:0] ring_tail,
    input  wire              slot_free,
    output reg               tail_step,
    output wire              alloc,

    // DESCRIPTOR READ
    output reg               ar_valid,
    input  wire              ar_ready,
    output reg  [ADDR_W-1:0] ar_addr,
    input  wire              r_valid,
    output reg  [      15:0] index,
    output wire              desc_valid,

    // CHECK RESULT
    input  wire check_valid,
    output wire idle
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ADDR = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;

  reg [1:0] state;

  wire start = (state == ST_IDLE) && enable && !halted && !hold && slot_free &&
      (ring_tail != ring_head);

  assign idle       = (state == ST_IDLE);
  assign desc_valid = (state == ST_DATA) && r_valid;
  assign alloc      = tail_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      tail_step <= 1'b0;
      ar_valid  <= 1'b0;
      ar_addr   <= {ADDR_W{1'b0}};
      index     <= 16'd0;
    end else begin
      tail_step <= start;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state    <= ST_ADDR;
            ar_valid <= 1'b1;
            ar_addr  <= ring_base + {{(ADDR_W - 22) {1'b0}}, ring_tail, 6'd0};
            index    <= ring_tail;
          end
        end
        ST_ADDR: begin
          if (ar_ready) begin
            state    <= ST_DATA;
            ar_valid <= 1'b0;
          end
        end
        ST_DATA: begin
          if (r_valid) begin
            state <= ST_CHECK;
          end
        end
        default: begin
          if (check_valid) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

endmodule
