// Output write-back: bursts of one row block, write responses and block status.
module prs_dq_write #(
    parameter integer ADDR_W = 40
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    // block to write
    input  wire              start,
    input  wire              blk_half,
    input  wire              blk_slot,
    input  wire [       7:0] blk_rb,
    input  wire [       8:0] blk_rows,
    input  wire [       3:0] blk_batch,
    input  wire [ADDR_W-1:0] blk_y_addr,
    input  wire [      31:0] blk_y_stride,
    output wire              active,
    output reg               done,
    // output buffer reads
    output wire              rd_en,
    output wire [       7:0] rd_addr,
    input  wire              rd_grant,
    input  wire [     255:0] rd_data,
    // AXI write, routed by the data-port arbiter
    output reg               aw_valid,
    input  wire              aw_ready,
    output reg  [ADDR_W-1:0] aw_addr,
    output reg  [       7:0] aw_len,
    output reg               w_valid,
    input  wire              w_ready,
    output reg  [     511:0] w_data,
    output reg  [      63:0] w_strb,
    output reg               w_last,
    input  wire              b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       1:0] b_resp,        // bit 1 flags SLVERR and DECERR
    /* verilator lint_on UNUSEDSIGNAL */
    // status
    output reg               st_valid,
    output reg               st_slot,
    output reg  [       7:0] st_code,
    output reg  [ADDR_W-1:0] st_loc,
    input  wire              flush_req,
    output reg               idle
);


  // The shared tables are included whole, so most entries go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_FIFO_DEPTH = 2;
  localparam integer BEAT_FIFO_CNT_W = 2;
  localparam integer BEAT_REC_W = 512 + 64 + 1;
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

  // OUTSTANDING BURSTS
  wire out_push;
  wire out_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_valid;  // a response always has a burst, see the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] out_addr;
  wire [OUT_CNT_W-1:0] out_count;

  // AW ENGINE
  reg aw_busy;
  reg aw_second;
  reg [3:0] aw_token;
  reg [ADDR_W-1:0] aw_base;

  wire [6:0] to_boundary = 7'd64 - {1'b0, aw_base[11:6]};
  wire fits = {3'd0, beats_per_token} <= to_boundary;
  wire [3:0] first_beats = fits ? beats_per_token : to_boundary[3:0];
  wire [3:0] second_beats = beats_per_token - first_beats;
  wire [ADDR_W-1:0] second_addr = aw_base + {{(ADDR_W - 10) {1'b0}}, first_beats, 6'd0};
  wire [ADDR_W-1:0] aw_addr_next = aw_second ? second_addr : aw_base;
  wire [3:0] aw_beats_next = aw_second ? second_beats : first_beats;
  wire aw_token_done = aw_second | fits;

  prs_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (aw_addr_next),
      .out_valid(out_valid),
      .out_ready(b_valid),
      .out_data (out_addr),
      .count    (out_count)
  );

  assign out_push = aw_busy & (~aw_valid | aw_ready) & ~flush_req & out_in_ready;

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
  wire beat_load;
  wire beat_load_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts <= {OUT_CNT_W{1'b0}};
    end else if (clear) begin
      w_bursts <= {OUT_CNT_W{1'b0}};
    end else begin
      w_bursts <= w_bursts + {{(OUT_CNT_W - 1) {1'b0}}, aw_valid & aw_ready} -
          {{(OUT_CNT_W - 1) {1'b0}}, beat_load & beat_load_last};
    end
  end

  // READ ENGINE
  reg rd_busy;
  reg rd_phase;
  reg [3:0] rd_token;
  reg [2:0] rd_beat;
  reg [ADDR_W-1:0] rd_base;
  reg [ADDR_W-1:0] rd_beat_addr;
  reg assembling;
  reg low_pending;
  reg high_pending;
  reg [255:0] low_word;
  reg [63:0] beat_strb;
  reg beat_last;

  wire [BEAT_FIFO_CNT_W-1:0] beat_count;
  wire beat_room = ({1'b0, beat_count} + {{BEAT_FIFO_CNT_W{1'b0}}, assembling}) <
      BEAT_FIFO_DEPTH[BEAT_FIFO_CNT_W:0];
  wire rd_start = rd_busy & ~rd_phase & beat_room;
  assign rd_en   = rd_start | (rd_busy & rd_phase);
  assign rd_addr = {half_q, rd_token[2:0], rd_beat, rd_phase};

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
      assembling <= 1'b0;
      low_pending <= 1'b0;
      high_pending <= 1'b0;
    end else if (clear) begin
      rd_busy <= 1'b0;
      rd_phase <= 1'b0;
      assembling <= 1'b0;
      low_pending <= 1'b0;
      high_pending <= 1'b0;
    end else begin
      low_pending  <= rd_start & rd_grant;
      high_pending <= rd_busy & rd_phase & rd_grant;
      if (high_pending) begin
        assembling <= 1'b0;
      end
      if (start) begin
        rd_busy <= 1'b1;
        rd_phase <= 1'b0;
        rd_token <= 4'd0;
        rd_beat <= 3'd0;
        rd_base <= block_base;
        rd_beat_addr <= block_base;
      end else if (rd_en && rd_grant) begin
        if (!rd_phase) begin
          rd_phase   <= 1'b1;
          assembling <= 1'b1;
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
      beat_strb <= start_strb;
      beat_last <= start_last;
    end
    if (low_pending) begin
      low_word <= rd_data;
    end
  end

  // BEAT QUEUE
  wire beat_valid;
  wire [BEAT_REC_W-1:0] beat_rec;
  /* verilator lint_off UNUSEDSIGNAL */
  wire beat_in_ready;  // reads start only with room for the beat
  /* verilator lint_on UNUSEDSIGNAL */

  prs_fifo #(
      .WIDTH(BEAT_REC_W),
      .DEPTH(BEAT_FIFO_DEPTH),
      .CNT_W(BEAT_FIFO_CNT_W)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (high_pending),
      .in_ready (beat_in_ready),
      .in_data  ({beat_last, beat_strb, rd_data, low_word}),
      .out_valid(beat_valid),
      .out_ready(beat_load),
      .out_data (beat_rec),
      .count    (beat_count)
  );

  // W REGISTER
  assign beat_load = beat_valid & (~w_valid | w_ready) & (w_bursts != {OUT_CNT_W{1'b0}});
  assign beat_load_last = beat_rec[BEAT_REC_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (clear) begin
      w_valid <= 1'b0;
    end else if (beat_load) begin
      w_valid <= 1'b1;
    end else if (w_ready) begin
      w_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_load) begin
      w_last <= beat_rec[BEAT_REC_W-1];
      w_strb <= beat_rec[BEAT_REC_W-2-:64];
      w_data <= beat_rec[511:0];
    end
  end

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
          err_loc  <= out_addr;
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
