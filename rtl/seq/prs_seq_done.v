// Row block commits, completion and error records, flush and halt.
module prs_seq_done #(
    parameter integer ADDR_W = 40
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ADDR_W-1:0] ring_base,

    // SLOTS
    input  wire [         1:0] busy,
    input  wire [         1:0] can_commit,
    input  wire [         1:0] all_committed,
    input  wire [         1:0] finished,
    input  wire [         1:0] err_final,
    input  wire [        15:0] err_code,
    input  wire [2*ADDR_W-1:0] err_loc,
    input  wire [        31:0] job_index,
    input  wire [        63:0] job_tag,
    input  wire [         1:0] job_irq,
    output reg                 oldest,
    output wire [         1:0] commit_slot,
    output wire [         1:0] commit_leave,
    output wire [         1:0] release_slot,
    output wire                err_active,

    // UNITS
    input  wire prs_dq_st_valid,
    input  wire prs_wf_idle,
    input  wire prs_act_idle,
    input  wire prs_dq_idle,
    input  wire fetch_idle,
    output reg  prs_seq_commit,
    output reg  prs_seq_flush_req,
    output reg  prs_seq_flush,

    // RECORD WRITES
    output reg               rec_aw_valid,
    input  wire              rec_aw_ready,
    output wire [ADDR_W-1:0] rec_aw_addr,
    output reg               rec_w_valid,
    input  wire              rec_w_ready,
    output wire [     511:0] rec_w_data,
    input  wire              rec_b_valid,
    input  wire [       1:0] rec_b_resp,

    // REGISTER UPDATES
    output reg              done_step,
    output reg              irq_done,
    output reg              err_set,
    output reg [       7:0] err_set_code,
    output reg [ADDR_W-1:0] err_set_loc,
    output reg [      15:0] err_set_job
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] ERR_IDLE = 3'd0;
  localparam [2:0] ERR_DRAIN = 3'd1;
  localparam [2:0] ERR_FLUSH = 3'd2;
  localparam [2:0] ERR_RECORD = 3'd3;
  localparam [2:0] ERR_HALT = 3'd4;

  reg  [       2:0] err_state;
  reg               commit_ptr;
  reg               pending;  // a committed block awaits its write status
  reg               rec_busy;
  reg               rec_error;  // the record in flight is an error record
  reg  [ADDR_W-1:0] rec_addr;
  reg  [       7:0] rec_code;
  reg  [ADDR_W-1:0] rec_loc;
  reg  [      31:0] rec_tag;
  reg  [      15:0] rec_index;

  wire [      15:0] oldest_index = oldest ? job_index[31:16] : job_index[15:0];
  wire [      31:0] oldest_tag = oldest ? job_tag[63:32] : job_tag[31:0];
  wire [ADDR_W-1:0] oldest_addr = ring_base + {{(ADDR_W - 22) {1'b0}}, oldest_index, 6'd0};

  // Held through the register update so that no fetch starts before HALTED.
  assign err_active = (err_state != ERR_IDLE) || err_set;

  // COMMITS
  // Blocks commit in ring order, one at a time, so a block writes only after
  // every earlier block has all its write responses. A job's blocks wait for
  // the record of the job before it, so that a failed record write finds no
  // output of a later job written or in flight, and a failed write of the
  // older job's last block, whose error becomes final after the pointer has
  // moved on, holds the next job until the flush.
  wire older_open = (commit_ptr != oldest);
  wire commit_go = !pending && can_commit[commit_ptr] && !older_open && !prs_seq_flush_req &&
      !err_active;
  wire leave_go = all_committed[commit_ptr];

  assign commit_slot  = {commit_go && commit_ptr, commit_go && !commit_ptr};
  assign commit_leave = {leave_go && commit_ptr, leave_go && !commit_ptr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ptr     <= 1'b0;
      pending        <= 1'b0;
      prs_seq_commit <= 1'b0;
    end else if (prs_seq_flush) begin
      commit_ptr     <= 1'b0;
      pending        <= 1'b0;
      prs_seq_commit <= 1'b0;
    end else begin
      prs_seq_commit <= commit_go;
      if (commit_go) begin
        pending <= 1'b1;
      end else if (prs_dq_st_valid) begin
        pending <= 1'b0;
      end
      if (leave_go) begin
        commit_ptr <= !commit_ptr;
      end
    end
  end

  // RECORDS
  wire success_go = !rec_busy && !err_active && busy[oldest] && finished[oldest];
  wire error_go = !rec_busy && !err_active && busy[oldest] && err_final[oldest] && !pending;
  wire rec_ok = rec_b_valid && (rec_b_resp == PRS_RESP_OKAY);
  wire rec_fail = rec_b_valid && (rec_b_resp != PRS_RESP_OKAY);
  wire success_end = rec_busy && !rec_error && rec_ok;

  assign release_slot = {success_end && oldest, success_end && !oldest};
  assign rec_aw_addr  = rec_addr;
  assign rec_w_data   = {384'd0, {(64 - ADDR_W) {1'b0}}, rec_loc, rec_tag, 1'b1, 23'd0, rec_code};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest       <= 1'b0;
      rec_busy     <= 1'b0;
      rec_error    <= 1'b0;
      rec_aw_valid <= 1'b0;
      rec_w_valid  <= 1'b0;
      rec_addr     <= {ADDR_W{1'b0}};
      rec_code     <= PRS_ERR_NONE;
      rec_loc      <= {ADDR_W{1'b0}};
      rec_tag      <= 32'd0;
      rec_index    <= 16'd0;
      done_step    <= 1'b0;
      irq_done     <= 1'b0;
    end else begin
      done_step <= success_end;
      irq_done  <= success_end && job_irq[oldest];

      if (rec_aw_valid && rec_aw_ready) begin
        rec_aw_valid <= 1'b0;
      end
      if (rec_w_valid && rec_w_ready) begin
        rec_w_valid <= 1'b0;
      end

      if (success_end) begin
        oldest <= !oldest;
      end else if (prs_seq_flush) begin
        oldest <= 1'b0;
      end

      if (rec_b_valid) begin
        rec_busy <= 1'b0;
      end

      if (success_go) begin
        rec_busy     <= 1'b1;
        rec_error    <= 1'b0;
        rec_aw_valid <= 1'b1;
        rec_w_valid  <= 1'b1;
        rec_addr     <= oldest_addr;
        rec_code     <= PRS_ERR_NONE;
        rec_loc      <= {ADDR_W{1'b0}};
        rec_tag      <= oldest_tag;
        rec_index    <= oldest_index;
      end else if (error_go) begin
        rec_error <= 1'b1;
        rec_addr  <= oldest_addr;
        rec_code  <= oldest ? err_code[15:8] : err_code[7:0];
        rec_loc   <= oldest ? err_loc[2*ADDR_W-1:ADDR_W] : err_loc[ADDR_W-1:0];
        rec_tag   <= oldest_tag;
        rec_index <= oldest_index;
      end else if ((err_state == ERR_FLUSH) && (rec_code != PRS_ERR_REC_WRITE)) begin
        rec_busy     <= 1'b1;
        rec_aw_valid <= 1'b1;
        rec_w_valid  <= 1'b1;
      end else if (rec_fail) begin
        // A failed record write reports the record itself.
        rec_error <= 1'b1;
        rec_code  <= PRS_ERR_REC_WRITE;
        rec_loc   <= rec_addr;
      end
    end
  end

  // ERROR SEQUENCE
  wire units_idle = prs_wf_idle && prs_act_idle && prs_dq_idle && fetch_idle && !pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_state         <= ERR_IDLE;
      prs_seq_flush_req <= 1'b0;
      prs_seq_flush     <= 1'b0;
      err_set           <= 1'b0;
      err_set_code      <= PRS_ERR_NONE;
      err_set_loc       <= {ADDR_W{1'b0}};
      err_set_job       <= 16'd0;
    end else begin
      prs_seq_flush <= 1'b0;
      err_set       <= 1'b0;
      case (err_state)
        ERR_IDLE: begin
          if (error_go || (rec_busy && !rec_error && rec_fail)) begin
            err_state         <= ERR_DRAIN;
            prs_seq_flush_req <= 1'b1;
          end
        end
        ERR_DRAIN: begin
          if (units_idle) begin
            err_state     <= ERR_FLUSH;
            prs_seq_flush <= 1'b1;
          end
        end
        ERR_FLUSH: begin
          prs_seq_flush_req <= 1'b0;
          err_state         <= (rec_code == PRS_ERR_REC_WRITE) ? ERR_HALT : ERR_RECORD;
        end
        ERR_RECORD: begin
          if (rec_b_valid) begin
            err_state <= ERR_HALT;
          end
        end
        default: begin
          err_state    <= ERR_IDLE;
          err_set      <= 1'b1;
          err_set_code <= rec_code;
          err_set_loc  <= rec_loc;
          err_set_job  <= rec_index;
        end
      endcase
    end
  end

endmodule
