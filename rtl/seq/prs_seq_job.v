// Progress and first error of the job held in one slot.
module prs_seq_job #(
    parameter integer ADDR_W = 40,
    parameter integer JI_W   = 309
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // LIFETIME
    input wire              alloc,
    input wire              capture,
    input wire [  JI_W-1:0] capture_info,
    input wire              load,
    input wire [       7:0] load_code,
    input wire [ADDR_W-1:0] load_loc,
    input wire              release_slot,

    // COMMANDS
    input wire wf_sent,
    input wire act_sent,
    input wire tiled,
    input wire commit,
    input wire commit_leave,

    // STATUS
    input wire              act_st_valid,
    input wire [       7:0] act_st_code,
    input wire [ADDR_W-1:0] act_st_loc,
    input wire              dec_st_valid,
    input wire [       7:0] dec_st_code,
    input wire [ADDR_W-1:0] dec_st_loc,
    input wire              dq_st_valid,
    input wire [       7:0] dq_st_code,
    input wire [ADDR_W-1:0] dq_st_loc,

    // STATE
    output reg               busy,
    output wire [  JI_W-1:0] info,
    output reg               wf_done,
    output reg               act_done,
    output reg               tile_done,
    output reg               err_valid,
    output reg  [       7:0] err_code,
    output reg  [ADDR_W-1:0] err_loc,

    // DERIVED
    output wire runnable,
    output wire can_commit,
    output wire all_committed,
    output wire finished,
    output wire err_final
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  // verilator lint_on UNUSEDPARAM

  // Errors rank in the job's logical order. A failed output write always
  // precedes a decoder error, because its block passed the decoder.
  localparam [1:0] RANK_DESC = 2'd0;
  localparam [1:0] RANK_ACT = 2'd1;
  localparam [1:0] RANK_DQ = 2'd2;
  localparam [1:0] RANK_DEC = 2'd3;

  wire [15:0] cols = info[PRS_JI_K+:16];
  wire [16:0] rows = info[PRS_JI_N+:17];

  reg         loaded;
  reg         commit_done;
  reg         act_back;
  reg  [ 8:0] blocks;
  reg  [ 8:0] dec_blocks;
  reg  [ 8:0] committed;
  reg  [ 8:0] written;
  reg  [ 1:0] err_rank;
  reg  [15:0] dec_cols_left;  // columns of the row block not yet passed

  wire        act_fail = act_st_valid && (act_st_code != PRS_ERR_NONE);
  wire        dec_fail = dec_st_valid && (dec_st_code != PRS_ERR_NONE);
  wire        dq_fail = dq_st_valid && (dq_st_code != PRS_ERR_NONE);
  wire        dec_pass = dec_st_valid && !dec_fail;
  wire        dq_pass = dq_st_valid && !dq_fail;
  wire        dec_block_end = (dec_cols_left <= PRS_SLICE_K[15:0]);

  // LIFETIME AND PROGRESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      loaded        <= 1'b0;
      wf_done       <= 1'b0;
      act_done      <= 1'b0;
      tile_done     <= 1'b0;
      commit_done   <= 1'b0;
      act_back      <= 1'b0;
      blocks        <= 9'd0;
      dec_blocks    <= 9'd0;
      committed     <= 9'd0;
      written       <= 9'd0;
      dec_cols_left <= 16'd0;
    end else if (flush || release_slot) begin
      busy          <= 1'b0;
      loaded        <= 1'b0;
      wf_done       <= 1'b0;
      act_done      <= 1'b0;
      tile_done     <= 1'b0;
      commit_done   <= 1'b0;
      act_back      <= 1'b0;
      blocks        <= 9'd0;
      dec_blocks    <= 9'd0;
      committed     <= 9'd0;
      written       <= 9'd0;
      dec_cols_left <= 16'd0;
    end else begin
      if (alloc) begin
        busy <= 1'b1;
      end
      if (load) begin
        loaded        <= 1'b1;
        blocks        <= rows[16:8] + {8'd0, (rows[7:0] != 8'd0)};
        dec_cols_left <= cols;
      end
      if (wf_sent) begin
        wf_done <= 1'b1;
      end
      if (act_sent) begin
        act_done <= 1'b1;
      end
      if (tiled) begin
        tile_done <= 1'b1;
      end
      if (commit_leave) begin
        commit_done <= 1'b1;
      end
      if (act_st_valid) begin
        act_back <= 1'b1;
      end
      if (dec_pass) begin
        if (dec_block_end) begin
          dec_blocks    <= dec_blocks + 9'd1;
          dec_cols_left <= cols;
        end else begin
          dec_cols_left <= dec_cols_left - PRS_SLICE_K[15:0];
        end
      end
      if (commit) begin
        committed <= committed + 9'd1;
      end
      if (dq_pass) begin
        written <= written + 9'd1;
      end
    end
  end

  // JOB RECORD
  // The record is written whole from the descriptor beat, two cycles before
  // the check result loads the slot, on its own gated clock.
  prs_gated_reg #(
      .WIDTH(JI_W)
  ) u_info (
      .clk (clk),
      .load(capture),
      .d   (capture_info),
      .q   (info)
  );

  // FIRST ERROR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_rank  <= RANK_DESC;
      err_code  <= PRS_ERR_NONE;
      err_loc   <= {ADDR_W{1'b0}};
    end else if (flush || release_slot) begin
      err_valid <= 1'b0;
      err_rank  <= RANK_DESC;
      err_code  <= PRS_ERR_NONE;
      err_loc   <= {ADDR_W{1'b0}};
    end else if (load && (load_code != PRS_ERR_NONE)) begin
      err_valid <= 1'b1;
      err_rank  <= RANK_DESC;
      err_code  <= load_code;
      err_loc   <= load_loc;
    end else if (act_fail && (!err_valid || (err_rank > RANK_ACT))) begin
      err_valid <= 1'b1;
      err_rank  <= RANK_ACT;
      err_code  <= act_st_code;
      err_loc   <= act_st_loc;
    end else if (dq_fail && (!err_valid || (err_rank > RANK_DQ))) begin
      err_valid <= 1'b1;
      err_rank  <= RANK_DQ;
      err_code  <= dq_st_code;
      err_loc   <= dq_st_loc;
    end else if (dec_fail && !err_valid) begin
      err_valid <= 1'b1;
      err_rank  <= RANK_DEC;
      err_code  <= dec_st_code;
      err_loc   <= dec_st_loc;
    end
  end

  // DERIVED
  wire act_ok = act_back && !(err_valid && (err_rank == RANK_ACT));

  assign runnable = loaded && !(err_valid && (err_rank == RANK_DESC));
  assign can_commit = loaded && act_ok && (committed != dec_blocks) &&
      !(err_valid && (err_rank == RANK_DQ));
  assign all_committed = loaded && !commit_done && (committed == blocks) &&
      !(err_valid && (err_rank == RANK_DESC));
  assign finished = loaded && !err_valid && act_ok && (written == blocks);

  // A weight or output error is final once no more blocks can commit, so
  // every block before it has been written.
  assign err_final = err_valid && ((err_rank == RANK_DESC) || (err_rank == RANK_ACT) ||
      (act_back && ((err_rank == RANK_DQ) || (committed == dec_blocks))));

endmodule
