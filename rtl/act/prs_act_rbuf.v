// Buffer of checked second-pass beats that feeds the quantizer a group of eight values at a time.
module prs_act_rbuf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         push_valid,
    input  wire [511:0] push_data,
    input  wire         prs_act_accept,
    input  wire         prs_seq_act_slot,
    input  wire [  3:0] prs_act_accept_batch,
    input  wire [ 14:0] prs_act_accept_k_minus_1,
    input  wire         room,
    output wire         group_valid,
    output wire [127:0] group_data,
    output reg  [  7:0] group_mask,
    output wire         group_slot,
    output wire [  2:0] group_token,
    output wire         group_first,
    output wire         group_tlast,
    output wire         pop,
    output reg  [  8:0] count
);

  localparam integer DEPTH = 256;
  localparam integer ADDR_W = 8;
  localparam integer HALF_W = 256;
  localparam integer JOB_W = 1 + 4 + 15;
  localparam integer GROUP_W = 12;  // group of a token, up to 4,096
  localparam integer TOKEN_W = 3;

  integer             lane;

  // JOBS IN ORDER
  wire                job_end;
  wire                job_valid;
  wire    [JOB_W-1:0] job_data;
  /* verilator lint_off UNUSEDSIGNAL */  // two jobs at most, as in the writer
  wire                job_in_ready;
  wire    [      1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (prs_act_accept),
      .in_ready (job_in_ready),
      .in_data  ({prs_seq_act_slot, prs_act_accept_batch, prs_act_accept_k_minus_1}),
      .out_valid(job_valid),
      .out_ready(job_end),
      .out_data (job_data),
      .count    (job_count)
  );

  wire job_slot = job_data[JOB_W-1];
  wire [3:0] job_batch = job_data[15+:4];
  wire [14:0] job_k_minus_1 = job_data[14:0];
  wire [GROUP_W-1:0] last_group = job_k_minus_1[14:3];
  wire [2:0] last_lane = job_k_minus_1[2:0];

  // READ POSITION
  // Group g of a token is quarter g mod 4 of beat g / 4. The low half of a
  // beat (groups 0 and 1) is kept in bank 0 and the high half in bank 1.
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] head;  // beat of the current group
  reg [GROUP_W-1:0] group;
  reg [TOKEN_W-1:0] token;
  reg [1:0] loaded;  // bank holds a half not yet used up

  wire bank = group[1];
  wire tlast = (group == last_group);
  wire half_end = group[0] || tlast;
  wire beat_end = (group[1:0] == 2'd3) || tlast;
  wire job_end_group = tlast && ({1'b0, token} == job_batch - 1'b1);
  wire issue = job_valid && loaded[bank] && room;

  assign job_end = issue && job_end_group;

  // NEXT HALF
  // The half after a low half is the high half of the same beat when the
  // token goes on past it, and otherwise the low half of the next beat, which
  // is in the same bank and can only be read as the current half is used up.
  wire next_high = !group[1] && ({group[GROUP_W-1:2], 2'b10} <= last_group);
  wire next_bank = next_high;
  wire [ADDR_W-1:0] next_addr = next_high ? head : head + 1'b1;
  wire next_there = next_high || (count > 9'd1);
  wire next_free = (next_bank != bank) ? !loaded[next_bank] : (issue && half_end);

  wire want_current = !loaded[bank] && (count != 9'd0);
  wire want_next = loaded[bank] && next_there && next_free;
  wire read = !push_valid && (want_current || want_next);
  wire read_bank = want_current ? bank : next_bank;
  wire [ADDR_W-1:0] read_addr = want_current ? head : next_addr;

  // BANKS
  // Each bank holds its last read half, which a group may use on a later cycle.
  wire [2*HALF_W-1:0] bank_half;

  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_bank
      wire bank_read = read && (read_bank == index);

      prs_ram_sp_keep #(
          .DEPTH (DEPTH),
          .WIDTH (HALF_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (push_valid || bank_read),
          .we   (push_valid),
          .addr (push_valid ? wr_ptr : read_addr),
          .wdata(push_data[index*HALF_W+:HALF_W]),
          .rdata(bank_half[index*HALF_W+:HALF_W])
      );
    end
  endgenerate

  // GROUP OUT
  wire [HALF_W-1:0] half_data = bank_half[bank*HALF_W+:HALF_W];

  assign group_valid = issue;
  assign group_data  = half_data[group[0]*128+:128];
  assign group_slot  = job_slot;
  assign group_token = token;
  assign group_first = (group == {GROUP_W{1'b0}});
  assign group_tlast = tlast;
  assign pop         = issue && beat_end;

  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      group_mask[lane] = !tlast || (lane <= last_lane);
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      head   <= {ADDR_W{1'b0}};
      count  <= 9'd0;
      group  <= {GROUP_W{1'b0}};
      token  <= {TOKEN_W{1'b0}};
      loaded <= 2'b00;
    end else if (clear) begin
      wr_ptr <= {ADDR_W{1'b0}};
      head   <= {ADDR_W{1'b0}};
      count  <= 9'd0;
      group  <= {GROUP_W{1'b0}};
      token  <= {TOKEN_W{1'b0}};
      loaded <= 2'b00;
    end else begin
      if (push_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      count <= count + {8'd0, push_valid} - {8'd0, pop};
      if (issue) begin
        if (tlast) begin
          group <= {GROUP_W{1'b0}};
          token <= job_end_group ? {TOKEN_W{1'b0}} : token + 1'b1;
        end else begin
          group <= group + 1'b1;
        end
        if (beat_end) begin
          head <= head + 1'b1;
        end
      end
      if (read && (read_bank == 1'b0)) begin
        loaded[0] <= 1'b1;
      end else if (issue && half_end && (bank == 1'b0)) begin
        loaded[0] <= 1'b0;
      end
      if (read && (read_bank == 1'b1)) begin
        loaded[1] <= 1'b1;
      end else if (issue && half_end && (bank == 1'b1)) begin
        loaded[1] <= 1'b0;
      end
    end
  end

endmodule
