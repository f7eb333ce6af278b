// Output write-back: bursts of one row block, write responses and block status.
module prs_dq_write #(
    parameter integer ADDR_W = 40
) (
    clk,
    rst_n,
    clear,
    start,
    blk_half,
    blk_slot,
    blk_rb,
    blk_rows,
    blk_batch,
    blk_y_addr,
    blk_y_stride,
    active,
    done,
    rd_en,
    rd_addr,
    rd_grant,
    rd_data,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    w_last,
    b_valid,
    b_resp,
    st_valid,
    st_slot,
    st_code,
    st_loc,
    flush_req,
    idle
);

  // The shared tables are included whole, so most entries go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  `include "prs_dq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire clear;
  // block to write
  input wire start;
  input wire blk_half;
  input wire blk_slot;
  input wire [7:0] blk_rb;
  input wire [8:0] blk_rows;
  input wire [3:0] blk_batch;
  input wire [ADDR_W-1:0] blk_y_addr;
  input wire [31:0] blk_y_stride;
  output wire active;
  output reg done;
  // output buffer reads
  output wire rd_en;
  output wire [7:0] rd_addr;
  input wire rd_grant;
  input wire [PRS_DQ_OBUF_W-1:0] rd_data;
  // AXI write, routed by the data-port arbiter
  output reg aw_valid;
  input wire aw_ready;
  output reg [ADDR_W-1:0] aw_addr;
  output reg [7:0] aw_len;
  output reg w_valid;
  input wire w_ready;
  output wire [PRS_BEAT_W-1:0] w_data;
  output reg [PRS_BEAT_BYTES-1:0] w_strb;
  output reg w_last;
  input wire b_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] b_resp;  // bit 1 flags SLVERR and DECERR
  /* verilator lint_on UNUSEDSIGNAL */
  // status
  output reg st_valid;
  output reg st_slot;
  output reg [7:0] st_code;
  output reg [ADDR_W-1:0] st_loc;
  input wire flush_req;
  output reg idle;

  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_CNT_W = 5;
  localparam [ADDR_W-1:0] BEAT_STEP = 64;

  // BLOCK REGISTERS
  reg blk_active;
  reg half_q;
  reg slot_q;
  reg [8:0] rows_q;
  reg [3:0] last_token_q;
  reg [31:0] stride_q;
  reg err_seen;
  reg [ADDR_W-1:0] err_loc;

  wire [3:0] beats_per_token = rows_q[8:5] + {3'd0, rows_q[4:0] != 5'd0};
  wire [2:0] last_beat = beats_per_token[2:0] - 1'b1;
  wire [ADDR_W-1:0] block_base = blk_y_addr + {{(ADDR_W - 17) {1'b0}}, blk_rb, 9'd0};

  assign active = blk_active;

  // BURST SPLIT
  // A token's beats form one burst, or two where they cross a 4 KiB page.
  function [3:0] first_burst;
    input [3:0] beats;
    input [5:0] page_beat;
    reg [6:0] to_boundary;
    begin
      to_boundary = 7'd64 - {1'b0, page_beat};
      first_burst = ({3'd0, beats} <= to_boundary) ? beats : to_boundary[3:0];
    end
  endfunction

  // OUTSTANDING BURSTS
  wire out_push;
  reg [OUT_CNT_W-1:0] out_count;
  wire out_in_ready = (out_count != OUT_DEPTH[OUT_CNT_W-1:0]);

  // AW ENGINE
  reg aw_busy;
  reg aw_second;
  reg [3:0] aw_token;
  reg [ADDR_W-1:0] aw_base;

  wire [3:0] first_beats = first_burst(beats_per_token, aw_base[11:6]);
  wire [3:0] second_beats = beats_per_token - first_beats;
  wire [ADDR_W-1:0] second_addr = aw_base + {{(ADDR_W - 10) {1'b0}}, first_beats, 6'd0};
  wire [ADDR_W-1:0] aw_addr_next = aw_second ? second_addr : aw_base;
  wire [3:0] aw_beats_next = aw_second ? second_beats : first_beats;
  wire aw_token_done = aw_second | (first_beats == beats_per_token);

  assign out_push = aw_busy & (~aw_valid | aw_ready) & ~flush_req & out_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= {OUT_CNT_W{1'b0}};
    end else if (clear) begin
      out_count <= {OUT_CNT_W{1'b0}};
    end else begin
      out_count <= out_count + {{(OUT_CNT_W - 1) {1'b0}}, out_push} -
          {{(OUT_CNT_W - 1) {1'b0}}, b_valid};
    end
  end

  // RESPONSE ADDRESSES
  // Responses return in burst order, so a second walk over the block's
  // bursts gives the address of each response without storing it.
  reg b_second;
  reg [ADDR_W-1:0] b_base;

  wire [3:0] b_first_beats = first_burst(beats_per_token, b_base[11:6]);
  wire [ADDR_W-1:0] b_addr = b_second ? b_base + {{(ADDR_W - 10) {1'b0}}, b_first_beats, 6'd0} :
      b_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_second <= 1'b0;
      b_base   <= {ADDR_W{1'b0}};
    end else if (start) begin
      b_second <= 1'b0;
      b_base   <= block_base;
    end else if (b_valid) begin
      if (b_second || b_first_beats == beats_per_token) begin
        b_second <= 1'b0;
        b_base   <= b_base + {{(ADDR_W - 32) {1'b0}}, stride_q};
      end else begin
        b_second <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_busy <= 1'b0;
      aw_second <= 1'b0;
      aw_token <= 4'd0;
      aw_base <= {ADDR_W{1'b0}};
      aw_valid <= 1'b0;
      aw_addr <= {ADDR_W{1'b0}};
      aw_len <= 8'd0;
    end else if (clear) begin
      aw_busy   <= 1'b0;
      aw_second <= 1'b0;
      aw_token  <= 4'd0;
      aw_valid  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_valid <= 1'b0;
      end
      if (start) begin
        aw_busy   <= 1'b1;
        aw_second <= 1'b0;
        aw_token  <= 4'd0;
        aw_base   <= block_base;
      end else if (out_push) begin
        aw_valid <= 1'b1;
        aw_addr  <= aw_addr_next;
        aw_len   <= {4'd0, aw_beats_next - 1'b1};
        if (aw_token_done) begin
          aw_second <= 1'b0;
          aw_token  <= aw_token + 1'b1;
          aw_base   <= aw_base + {{(ADDR_W - 32) {1'b0}}, stride_q};
          if (aw_token == last_token_q) begin
            aw_busy <= 1'b0;
          end
        end else begin
          aw_second <= 1'b1;
        end
      end
    end
  end

  // W ALLOWANCE
  // Beats of a burst are sent only after its AW, so W follows AW order.
  reg [OUT_CNT_W-1:0] w_bursts;
  wire w_fire = w_valid & w_ready;
  wire [OUT_CNT_W-1:0] w_bursts_next = w_bursts + {{(OUT_CNT_W - 1) {1'b0}}, aw_valid & aw_ready} -
      {{(OUT_CNT_W - 1) {1'b0}}, w_fire & w_last};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts <= {OUT_CNT_W{1'b0}};
    end else if (clear) begin
      w_bursts <= {OUT_CNT_W{1'b0}};
    end else begin
      w_bursts <= w_bursts_next;
    end
  end

  // READ ENGINE
  // A beat is its two buffer words. The low word is taken into a register in
  // the cycle its data arrives, and the high word is the one the buffer holds
  // from its last read. The next beat's first read goes out in the cycle the
  // held beat is taken, so the high word is not replaced while the beat waits.
  reg rd_busy;
  reg rd_phase;
  reg [3:0] rd_token;
  reg [2:0] rd_beat;
  reg [ADDR_W-1:0] rd_base;
  reg [ADDR_W-1:0] rd_beat_addr;
  reg low_pending;
  reg beat_held;
  wire [PRS_DQ_OBUF_W-1:0] low_word;

  wire rd_start = rd_busy & ~rd_phase & (~beat_held | w_fire);
  assign rd_en   = rd_start | (rd_busy & rd_phase);
  assign rd_addr = {half_q, rd_token[2:0], rd_beat, rd_phase};
  wire high_grant = rd_busy & rd_phase & rd_grant;
  wire held_next = high_grant | (beat_held & ~w_fire);

  wire final_beat = (rd_beat == last_beat);
  wire [5:0] tail_outputs = {1'b0, rows_q[4:0]};
  wire [63:0] tail_strb = (64'd1 << {tail_outputs, 1'b0}) - 64'd1;
  wire [63:0] start_strb = (final_beat && rows_q[4:0] != 5'd0) ? tail_strb : {64{1'b1}};
  wire start_last = final_beat | (rd_beat_addr[11:6] == 6'h3f);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      rd_phase <= 1'b0;
      rd_token <= 4'd0;
      rd_beat <= 3'd0;
      rd_base <= {ADDR_W{1'b0}};
      rd_beat_addr <= {ADDR_W{1'b0}};
      low_pending <= 1'b0;
      beat_held <= 1'b0;
      w_valid <= 1'b0;
    end else if (clear) begin
      rd_busy <= 1'b0;
      rd_phase <= 1'b0;
      low_pending <= 1'b0;
      beat_held <= 1'b0;
      w_valid <= 1'b0;
    end else begin
      low_pending <= rd_start & rd_grant;
      beat_held <= held_next;
      w_valid <= held_next & (w_bursts_next != {OUT_CNT_W{1'b0}});
      if (start) begin
        rd_busy <= 1'b1;
        rd_phase <= 1'b0;
        rd_token <= 4'd0;
        rd_beat <= 3'd0;
        rd_base <= block_base;
        rd_beat_addr <= block_base;
      end else if (rd_en && rd_grant) begin
        if (!rd_phase) begin
          rd_phase <= 1'b1;
        end else begin
          rd_phase <= 1'b0;
          if (final_beat) begin
            rd_beat <= 3'd0;
            rd_token <= rd_token + 1'b1;
            rd_base <= rd_base + {{(ADDR_W - 32) {1'b0}}, stride_q};
            rd_beat_addr <= rd_base + {{(ADDR_W - 32) {1'b0}}, stride_q};
            if (rd_token == last_token_q) begin
              rd_busy <= 1'b0;
            end
          end else begin
            rd_beat <= rd_beat + 1'b1;
            rd_beat_addr <= rd_beat_addr + BEAT_STEP;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_start && rd_grant) begin
      w_strb <= start_strb;
      w_last <= start_last;
    end
  end

  prs_gated_reg #(
      .WIDTH(PRS_DQ_OBUF_W)
  ) u_low_reg (
      .clk (clk),
      .load(low_pending),
      .d   (rd_data),
      .q   (low_word)
  );

  assign w_data = {rd_data, low_word};

  // RESPONSES AND STATUS
  wire b_error = b_valid & b_resp[1];
  wire finished = blk_active & ~aw_busy & ~aw_valid & ~rd_busy & (out_count == {OUT_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_active <= 1'b0;
      half_q <= 1'b0;
      slot_q <= 1'b0;
      rows_q <= 9'd0;
      last_token_q <= 4'd0;
      stride_q <= 32'd0;
      err_seen <= 1'b0;
      err_loc <= {ADDR_W{1'b0}};
      done <= 1'b0;
      st_valid <= 1'b0;
      st_slot <= 1'b0;
      st_code <= PRS_ERR_NONE;
      st_loc <= {ADDR_W{1'b0}};
      idle <= 1'b0;
    end else if (clear) begin
      blk_active <= 1'b0;
      err_seen <= 1'b0;
      done <= 1'b0;
      st_valid <= 1'b0;
      idle <= 1'b1;
    end else begin
      done <= 1'b0;
      st_valid <= 1'b0;
      idle <= ~aw_valid & (out_count == {OUT_CNT_W{1'b0}}) & ~out_push;
      if (start) begin
        blk_active <= 1'b1;
        half_q <= blk_half;
        slot_q <= blk_slot;
        rows_q <= blk_rows;
        last_token_q <= blk_batch - 1'b1;
        stride_q <= blk_y_stride;
        err_seen <= 1'b0;
      end else begin
        if (b_error && !err_seen) begin
          err_seen <= 1'b1;
          err_loc  <= b_addr;
        end
        if (finished) begin
          blk_active <= 1'b0;
          done <= 1'b1;
          st_valid <= 1'b1;
          st_slot <= slot_q;
          st_code <= err_seen ? PRS_ERR_Y_WRITE : PRS_ERR_NONE;
          st_loc <= err_seen ? err_loc : {ADDR_W{1'b0}};
        end
      end
    end
  end

endmodule
