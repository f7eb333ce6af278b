// Single-port RAM wrapper with a registered read port.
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

  localparam integer MACRO_W = 256;

`ifdef PRS_ASAP7
  localparam integer MACRO_D = 256;
  localparam integer USE_MACRO = 1;

  // MACRO FIT CHECK
  // Synthesis builds every RAM from macros. The undefined module stops
  // elaboration for a width or depth the macro cannot hold, which would
  // otherwise be built from flops.
  generate
    if (((WIDTH % MACRO_W) != 0) || (DEPTH > MACRO_D)) begin : g_fit_check
      prs_ram_sp_macro_unfit u_fit_check ();
    end
  endgenerate
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      // MACRO COLUMNS
      // A shallower RAM leaves the macro's upper words unused.
      wire [7:0] macro_addr;

      if (ADDR_W < 8) begin : g_pad
        assign macro_addr = {{(8 - ADDR_W) {1'b0}}, addr};
      end else begin : g_full
        assign macro_addr = addr[7:0];
      end

      genvar column;
      for (column = 0; column < WIDTH / MACRO_W; column = column + 1) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata[column*MACRO_W+:MACRO_W]),
            .rd_out (rdata[column*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_model
      // BEHAVIOURAL MODEL
      // The macro's read port is only defined in the cycle after a read, so
      // the model drives X there on every other cycle, writes included.
      // A two-state simulator gets a new random value each time instead.
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

`ifdef VERILATOR
      localparam integer WORDS = (WIDTH + 31) / 32;
      reg [WORDS*32-1:0] garbage;
      integer word;

      always @(*) begin
        garbage = {WORDS * 32{1'b0}};
        for (word = 0; word < WORDS; word = word + 1) begin
          garbage[word*32+:32] = $urandom;
        end
      end
`elsif PRS_FORMAL
      // Left undriven so that a proof takes it as a free value on every
      // cycle. An X constant would be folded away by the tool.
      wire [WIDTH-1:0] garbage;
`else
      wire [WIDTH-1:0] garbage = {WIDTH{1'bx}};
`endif

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
        if (ce && !we) begin
          rdata_reg <= mem[addr];
        end else begin
          rdata_reg <= garbage[WIDTH-1:0];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
