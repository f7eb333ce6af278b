// AXI4-Lite register file of the sequencer.
module prs_reg #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96,
    parameter integer ADDR_W  = 40
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE
    // Registers are word aligned, so address bits 1:0 are not decoded.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [11:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output reg         s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output reg         s_axil_wready,
    output reg  [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        s_axil_arvalid,
    output reg         s_axil_arready,
    output reg  [31:0] s_axil_rdata,
    output reg  [ 1:0] s_axil_rresp,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,

    // RING STATE TO THE SEQUENCER
    output reg               prs_reg_enable,
    output wire [ADDR_W-1:0] prs_reg_ring_base,
    output reg  [      15:0] prs_reg_ring_head,
    output reg  [      15:0] prs_reg_ring_tail,
    output reg               prs_reg_halted,

    // HARDWARE UPDATES
    input wire              prs_seq_tail_step,
    input wire              prs_seq_done_step,
    input wire              prs_seq_irq_done,
    input wire              prs_seq_err_set,
    input wire [       7:0] prs_seq_err_code,
    input wire [ADDR_W-1:0] prs_seq_err_loc,
    input wire [      15:0] prs_seq_err_job,

    output wire irq
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  `include "prs_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer BASE_HI_W = ADDR_W - 32;
  localparam [31:0] BUILD_VALUE = {8'd0, ADDR_W[7:0], LANES[7:0], 7'd0, BUILD_R[0]};

  // STATE
  reg [         31:6] base_lo;
  reg [BASE_HI_W-1:0] base_hi;
  reg [          1:0] irq_status;
  reg [          1:0] irq_enable;
  reg [          7:0] err_code;
  reg [   ADDR_W-1:0] err_loc;
  reg [         15:0] err_job;
  reg [         15:0] prs_reg_ring_size;
  reg [         15:0] prs_reg_ring_done;

  assign prs_reg_ring_base = {base_hi, base_lo, 6'd0};

  wire        busy = (prs_reg_ring_done != prs_reg_ring_head);
  wire [15:0] size_last = prs_reg_ring_size - 16'd1;

  // REQUEST BUFFERS
  // The ready outputs come from flops, so each channel takes a request only
  // into an empty buffer and drops ready for the cycle after.
  reg         aw_full;
  reg  [11:2] aw_addr;
  reg         w_full;
  reg  [31:0] w_data;
  reg  [ 3:0] w_strb;
  reg         ar_full;
  reg  [11:2] ar_addr;

  wire        aw_take = s_axil_awvalid && s_axil_awready;
  wire        w_take = s_axil_wvalid && s_axil_wready;
  wire        ar_take = s_axil_arvalid && s_axil_arready;

  // A write has arrived once its address and data are both held. A held read
  // waits only in the cycle a write is applied, so a read and a write arriving
  // together are served write first. A read never waits on BREADY, because AXI
  // lets a manager hold BREADY low until its read returns.
  wire        wr_held = aw_full && w_full;
  wire        wr_fire = wr_held && (!s_axil_bvalid || s_axil_bready);
  wire        rd_fire = ar_full && !wr_fire && (!s_axil_rvalid || s_axil_rready);

  wire        aw_full_next = aw_take || (aw_full && !wr_fire);
  wire        w_full_next = w_take || (w_full && !wr_fire);
  wire        ar_full_next = ar_take || (ar_full && !rd_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full        <= 1'b0;
      aw_addr        <= 10'd0;
      w_full         <= 1'b0;
      w_data         <= 32'd0;
      w_strb         <= 4'd0;
      ar_full        <= 1'b0;
      ar_addr        <= 10'd0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      aw_full        <= aw_full_next;
      w_full         <= w_full_next;
      ar_full        <= ar_full_next;
      s_axil_awready <= !aw_full_next;
      s_axil_wready  <= !w_full_next;
      s_axil_arready <= !ar_full_next;

      if (aw_take) begin
        aw_addr <= s_axil_awaddr[11:2];
      end
      if (w_take) begin
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (ar_take) begin
        ar_addr <= s_axil_araddr[11:2];
      end
    end
  end

  // WRITE DECODE
  wire [31:0] wmask = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  wire [11:0] waddr = {aw_addr, 2'b00};

  wire wr_ctrl = wr_fire && (waddr == PRS_REG_CTRL);
  wire wr_base_lo = wr_fire && (waddr == PRS_REG_RING_BASE_LO);
  wire wr_base_hi = wr_fire && (waddr == PRS_REG_RING_BASE_HI);
  wire wr_size = wr_fire && (waddr == PRS_REG_RING_SIZE);
  wire wr_head = wr_fire && (waddr == PRS_REG_RING_HEAD);
  wire wr_irq_st = wr_fire && (waddr == PRS_REG_IRQ_STATUS);
  wire wr_irq_en = wr_fire && (waddr == PRS_REG_IRQ_ENABLE);
  wire wr_ring = wr_base_lo || wr_base_hi || wr_size;

  wire [31:0] base_lo_word = {base_lo, 6'd0};
  wire [31:0] base_hi_word = {{(32 - BASE_HI_W) {1'b0}}, base_hi};
  // Only the implemented bits of the merged words are kept.
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] base_lo_new = (base_lo_word & ~wmask) | (w_data & wmask);
  wire [31:0] base_hi_new = (base_hi_word & ~wmask) | (w_data & wmask);
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] size_new = (prs_reg_ring_size & ~wmask[15:0]) | (w_data[15:0] & wmask[15:0]);
  wire [15:0] head_new = (prs_reg_ring_head & ~wmask[15:0]) | (w_data[15:0] & wmask[15:0]);

  // RING_SIZE of 0 means 65,536 slots, so every index is in range.
  wire head_bad = (prs_reg_ring_size != 16'd0) && (head_new >= prs_reg_ring_size);
  wire ring_ok = wr_ring && !busy;
  wire head_ok = wr_head && !head_bad;

  reg wr_legal;
  always @(*) begin
    case (waddr)
      PRS_REG_CTRL, PRS_REG_IRQ_STATUS, PRS_REG_IRQ_ENABLE: wr_legal = 1'b1;
      PRS_REG_RING_BASE_LO, PRS_REG_RING_BASE_HI, PRS_REG_RING_SIZE: wr_legal = !busy;
      PRS_REG_RING_HEAD: wr_legal = !head_bad;
      default: wr_legal = 1'b0;
    endcase
  end

  // RING INDICES
  wire [15:0] tail_next = (prs_reg_ring_tail == size_last) ? 16'd0 : prs_reg_ring_tail + 16'd1;
  wire [15:0] done_next = (prs_reg_ring_done == size_last) ? 16'd0 : prs_reg_ring_done + 16'd1;
  wire [15:0] job_next = (prs_seq_err_job == size_last) ? 16'd0 : prs_seq_err_job + 16'd1;

  // REGISTER UPDATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_reg_enable    <= 1'b0;
      base_lo           <= 26'd0;
      base_hi           <= {BASE_HI_W{1'b0}};
      prs_reg_ring_size <= 16'd0;
      prs_reg_ring_head <= 16'd0;
      prs_reg_ring_tail <= 16'd0;
      prs_reg_ring_done <= 16'd0;
      prs_reg_halted    <= 1'b0;
      irq_status        <= 2'd0;
      irq_enable        <= 2'd0;
      err_code          <= 8'd0;
      err_loc           <= {ADDR_W{1'b0}};
      err_job           <= 16'd0;
    end else begin
      if (wr_ctrl && w_strb[0]) begin
        prs_reg_enable <= w_data[PRS_CTRL_ENABLE];
      end

      if (ring_ok && wr_base_lo) begin
        base_lo <= base_lo_new[31:6];
      end
      if (ring_ok && wr_base_hi) begin
        base_hi <= base_hi_new[BASE_HI_W-1:0];
      end
      if (ring_ok && wr_size) begin
        prs_reg_ring_size <= size_new;
      end

      if (ring_ok) begin
        prs_reg_ring_head <= 16'd0;
      end else if (head_ok) begin
        prs_reg_ring_head <= head_new;
      end

      if (prs_seq_err_set) begin
        prs_reg_ring_tail <= job_next;
      end else if (prs_seq_tail_step) begin
        prs_reg_ring_tail <= tail_next;
      end else if (ring_ok) begin
        prs_reg_ring_tail <= 16'd0;
      end

      if (prs_seq_err_set) begin
        prs_reg_ring_done <= job_next;
      end else if (prs_seq_done_step) begin
        prs_reg_ring_done <= done_next;
      end else if (ring_ok) begin
        prs_reg_ring_done <= 16'd0;
      end

      // A hardware set wins over RESUME and over a software clear.
      if (prs_seq_err_set) begin
        prs_reg_halted <= 1'b1;
      end else if (wr_ctrl && w_strb[0] && w_data[PRS_CTRL_RESUME]) begin
        prs_reg_halted <= 1'b0;
      end

      irq_status <= (irq_status & ~({2{wr_irq_st && w_strb[0]}} & w_data[1:0])) |
          {prs_seq_err_set, prs_seq_irq_done};

      if (wr_irq_en && w_strb[0]) begin
        irq_enable <= w_data[1:0];
      end

      if (prs_seq_err_set) begin
        err_code <= prs_seq_err_code;
        err_loc  <= prs_seq_err_loc;
        err_job  <= prs_seq_err_job;
      end
    end
  end

  // WRITE RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= PRS_RESP_OKAY;
    end else if (wr_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= wr_legal ? PRS_RESP_OKAY : PRS_RESP_SLVERR;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // READ MUX
  wire [11:0] raddr = {ar_addr, 2'b00};
  wire [63:0] err_loc_word = {{(64 - ADDR_W) {1'b0}}, err_loc};
  reg  [31:0] rd_value;
  reg         rd_legal;

  always @(*) begin
    rd_legal = 1'b1;
    case (raddr)
      PRS_REG_ID:           rd_value = PRS_ID_VALUE;
      PRS_REG_VERSION:      rd_value = PRS_VERSION_VALUE;
      PRS_REG_BUILD:        rd_value = BUILD_VALUE;
      PRS_REG_CTRL:         rd_value = {31'd0, prs_reg_enable};
      PRS_REG_STATUS:       rd_value = {30'd0, prs_reg_halted, busy};
      PRS_REG_RING_BASE_LO: rd_value = base_lo_word;
      PRS_REG_RING_BASE_HI: rd_value = base_hi_word;
      PRS_REG_RING_SIZE:    rd_value = {16'd0, prs_reg_ring_size};
      PRS_REG_RING_HEAD:    rd_value = {16'd0, prs_reg_ring_head};
      PRS_REG_RING_TAIL:    rd_value = {16'd0, prs_reg_ring_tail};
      PRS_REG_RING_DONE:    rd_value = {16'd0, prs_reg_ring_done};
      PRS_REG_IRQ_STATUS:   rd_value = {30'd0, irq_status};
      PRS_REG_IRQ_ENABLE:   rd_value = {30'd0, irq_enable};
      PRS_REG_ERR_CODE:     rd_value = {24'd0, err_code};
      PRS_REG_ERR_LOC_LO:   rd_value = err_loc_word[31:0];
      PRS_REG_ERR_LOC_HI:   rd_value = err_loc_word[63:32];
      PRS_REG_ERR_JOB:      rd_value = {16'd0, err_job};
      default: begin
        rd_value = 32'd0;
        rd_legal = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= PRS_RESP_OKAY;
      s_axil_rdata  <= 32'd0;
    end else if (rd_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= rd_legal ? PRS_RESP_OKAY : PRS_RESP_SLVERR;
      s_axil_rdata  <= rd_value;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // INTERRUPT
  assign irq = |(irq_status & irq_enable);

endmodule
