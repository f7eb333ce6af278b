// Table builder: one table per pass, written into the array's spare bank.
module prs_tbl #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96
) (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_tc_tbl_valid,
    prs_tbl_tc_ready,
    prs_seq_tc_tbl,
    prs_act_base,
    prs_act_tokens,
    prs_tbl_sp_rd_valid,
    prs_tbl_sp_rd_addr,
    prs_act_sp_rd_data,
    prs_tbl_free_valid,
    prs_tbl_free_bytes,
    prs_tbl_tw_valid,
    prs_tbl_tw_lane,
    prs_tbl_tw_rep,
    prs_tbl_tw_data,
    prs_tbl_tdone,
    prs_lut_trel,
    prs_tbl_qs_valid,
    prs_tbl_qs_chunk,
    prs_tbl_qs_data,
    prs_tbl_qs_last,
    prs_seq_flush
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam integer SP_ADDR_W = 16;  // scratchpad byte address
  localparam integer SP_BYTES_W = 17;  // up to 65,536 bytes
  localparam integer TOKENS_W = 4;  // tokens written, 0..8
  localparam integer TOKEN_W = 3;
  localparam integer K_W = 16;
  localparam integer K0_W = 15;
  localparam integer KW_W = 9;
  localparam integer LANE_W = 7;
  localparam integer Q_W = 8;
  localparam integer GROUP_W = 4 * Q_W;
  localparam integer CHUNK_BYTES = 32;  // bytes of one scratchpad read
  localparam integer CHUNK_W = CHUNK_BYTES * Q_W;
  localparam integer CHUNK_IDX_W = 4;
  localparam integer COUNT_W = 6;  // bytes kept from a read, 0..32
  localparam integer REMAIN_W = 10;  // signed bytes left in the slice
  localparam integer QUARTER_W = 2;
  localparam integer LEFT_W = 4;  // groups left in the chunk register
  localparam integer GAP_W = 3;
  localparam integer CREDIT_W = 2;

  // LAYOUT
  // With LANES = 24 a pass is one quarter of a tile for one token, and its
  // table holds 24 groups, read as three chunks of eight.
  localparam integer QUARTERS = PRS_SLICE_GROUPS / LANES;
  localparam QUARTERED = (QUARTERS > 1);
  localparam integer LAST_QUARTER_INDEX = QUARTERS - 1;
  localparam [QUARTER_W-1:0] LAST_QUARTER = LAST_QUARTER_INDEX[QUARTER_W-1:0];
  localparam [CHUNK_IDX_W-1:0] LAST_CHUNK_PACKED = QUARTERED ? 4'd2 : 4'd3;  // 24 or 32 groups
  localparam [CHUNK_IDX_W-1:0] LAST_CHUNK_UNPACKED = QUARTERED ? 4'd2 : 4'd11;  // 24 or 96 groups

  // CONSTANTS
  localparam [GAP_W-1:0] ISSUE_GAP = 3'd7;  // idle cycles after a read
  localparam [CREDIT_W-1:0] BANK_CREDITS = 2'd2;
  localparam [LEFT_W-1:0] GROUPS_PER_CHUNK = 4'd8;
  localparam [REMAIN_W-1:0] CHUNK_STEP = 10'd32;
  localparam [COUNT_W-1:0] FULL_COUNT = 6'd32;

  // PORTS
  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */  // only K of the job record and some tile fields are used
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  input wire prs_seq_tc_tbl_valid;
  output reg prs_tbl_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_tbl;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [2*SP_ADDR_W-1:0] prs_act_base;
  input wire [2*TOKENS_W-1:0] prs_act_tokens;
  output reg prs_tbl_sp_rd_valid;
  output reg [SP_ADDR_W-1:0] prs_tbl_sp_rd_addr;
  input wire [CHUNK_W-1:0] prs_act_sp_rd_data;
  output reg prs_tbl_free_valid;
  output reg [SP_BYTES_W-1:0] prs_tbl_free_bytes;

  output reg prs_tbl_tw_valid;
  output reg [LANE_W-1:0] prs_tbl_tw_lane;
  output reg prs_tbl_tw_rep;
  output wire [PRS_TBL_DATA_W-1:0] prs_tbl_tw_data;
  output reg prs_tbl_tdone;
  input wire prs_lut_trel;

  output wire prs_tbl_qs_valid;
  output wire [CHUNK_IDX_W-1:0] prs_tbl_qs_chunk;
  output wire [CHUNK_W-1:0] prs_tbl_qs_data;
  output wire prs_tbl_qs_last;

  input wire prs_seq_flush;

  // LAYOUT CHECK
  // Tables are laid out for 96 and 24 lanes only. The undefined module stops
  // elaboration for any other value.
  generate
    if ((LANES != PRS_SLICE_GROUPS) && (LANES * 4 != PRS_SLICE_GROUPS)) begin : g_lanes_check
      prs_tbl_lanes_unsupported u_lanes_check ();
    end
  endgenerate

  // COMMAND BUFFER
  reg                prs_tbl_cmd_full;
  reg                prs_tbl_cmd_slot;
  reg  [   K0_W-1:0] prs_tbl_cmd_k0;
  reg  [   KW_W-1:0] prs_tbl_cmd_kw;
  reg                prs_tbl_cmd_packed;
  reg  [TOKEN_W-1:0] prs_tbl_cmd_last_token;
  reg                prs_tbl_cmd_job_last;

  wire               prs_tbl_cmd_accept = prs_seq_tc_tbl_valid && prs_tbl_tc_ready;
  wire               prs_tbl_cmd_load;
  wire               prs_tbl_cmd_full_next;
  // Batch 8 is 4'b1000, so its low bits minus one give token 7 as well.
  wire [TOKEN_W-1:0] prs_tbl_tc_last_token = prs_seq_tc_tbl[PRS_TC_BATCH+:TOKEN_W] - 1'b1;

  assign prs_tbl_cmd_full_next = prs_tbl_cmd_accept || (prs_tbl_cmd_full && !prs_tbl_cmd_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_cmd_full <= 1'b0;
      prs_tbl_tc_ready <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_tbl_cmd_full <= 1'b0;
      prs_tbl_tc_ready <= 1'b0;
    end else begin
      prs_tbl_cmd_full <= prs_tbl_cmd_full_next;
      prs_tbl_tc_ready <= !prs_tbl_cmd_full_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_cmd_slot       <= 1'b0;
      prs_tbl_cmd_k0         <= {K0_W{1'b0}};
      prs_tbl_cmd_kw         <= {KW_W{1'b0}};
      prs_tbl_cmd_packed     <= 1'b0;
      prs_tbl_cmd_last_token <= {TOKEN_W{1'b0}};
      prs_tbl_cmd_job_last   <= 1'b0;
    end else if (prs_tbl_cmd_accept) begin
      prs_tbl_cmd_slot       <= prs_seq_tc_tbl[PRS_TC_SLOT];
      prs_tbl_cmd_k0         <= prs_seq_tc_tbl[PRS_TC_K0+:K0_W];
      prs_tbl_cmd_kw         <= prs_seq_tc_tbl[PRS_TC_KW+:KW_W];
      prs_tbl_cmd_packed     <= prs_seq_tc_tbl[PRS_TC_PACKED];
      prs_tbl_cmd_last_token <= prs_tbl_tc_last_token;
      prs_tbl_cmd_job_last   <= prs_seq_tc_tbl[PRS_TC_JOB_LAST];
    end
  end

  // TILE STATE
  reg prs_tbl_active_s0;
  reg prs_tbl_slot_s0;
  reg prs_tbl_packed_s0;
  reg prs_tbl_job_last_s0;
  reg [TOKEN_W-1:0] prs_tbl_last_token_s0;
  reg [K_W-1:0] prs_tbl_k_s0;
  reg [KW_W-1:0] prs_tbl_kw_s0;
  reg [TOKEN_W-1:0] prs_tbl_token_s0;
  reg [SP_BYTES_W-1:0] prs_tbl_token_offset_s0;  // token * K
  reg [SP_ADDR_W-1:0] prs_tbl_pass_addr_s0;  // base + token * K + k0
  reg [QUARTER_W-1:0] prs_tbl_quarter_s0;
  reg [CHUNK_IDX_W-1:0] prs_tbl_chunk_s0;  // chunk within the table
  reg [GAP_W-1:0] prs_tbl_gap_s0;
  reg prs_tbl_bank_s0;
  reg [CREDIT_W-1:0] prs_tbl_credits;

  wire [K_W-1:0] prs_tbl_job_k = prs_tbl_cmd_slot ? prs_seq_job_info[PRS_JI_W+PRS_JI_K+:K_W]
                                                  : prs_seq_job_info[PRS_JI_K+:K_W];
  wire [SP_ADDR_W-1:0] prs_tbl_job_base = prs_tbl_cmd_slot ? prs_act_base[SP_ADDR_W+:SP_ADDR_W]
                                                           : prs_act_base[0+:SP_ADDR_W];
  wire [SP_ADDR_W-1:0] prs_tbl_tile_addr = prs_tbl_job_base + {1'b0, prs_tbl_cmd_k0};

  wire [TOKENS_W-1:0] prs_tbl_tokens_s0 = prs_tbl_slot_s0 ? prs_act_tokens[TOKENS_W+:TOKENS_W]
                                                          : prs_act_tokens[0+:TOKENS_W];

  assign prs_tbl_cmd_load = prs_tbl_cmd_full && !prs_tbl_active_s0;

  // SLICE CHUNK
  // Quarter q reads groups 24q to 24q + 23 of the slice. A packed tile has
  // only 32 groups, whose copies sit in lanes g, g + 32 and g + 64 of the
  // lane row, so its quarter q reads groups (24q + g) mod 32.
  wire [CHUNK_IDX_W-1:0] prs_tbl_slice_chunk_s0;

  generate
    if (QUARTERED) begin : g_quarter_chunk
      wire [CHUNK_IDX_W-1:0] chunk = {1'b0, prs_tbl_quarter_s0, 1'b0} + {2'b00, prs_tbl_quarter_s0}
          + prs_tbl_chunk_s0;
      assign prs_tbl_slice_chunk_s0 = prs_tbl_packed_s0 ? {2'b00, chunk[1:0]} : chunk;
    end else begin : g_pass_chunk
      assign prs_tbl_slice_chunk_s0 = prs_tbl_chunk_s0;
    end
  endgenerate

  wire [SP_ADDR_W-1:0] prs_tbl_chunk_addr_s0 = prs_tbl_pass_addr_s0
      + {{(SP_ADDR_W - CHUNK_IDX_W - 5) {1'b0}}, prs_tbl_slice_chunk_s0, 5'b00000};
  wire [REMAIN_W-1:0] prs_tbl_remain_s0 = {1'b0, prs_tbl_kw_s0}
      - {prs_tbl_slice_chunk_s0, 5'b00000};  // kw - 32 * chunk

  // ISSUE
  // A pass starts once its token is in the scratchpad and a bank is free.
  // Later chunks of the pass follow every eight cycles, one group a cycle.
  wire prs_tbl_pass_first_s0 = (prs_tbl_chunk_s0 == {CHUNK_IDX_W{1'b0}});
  wire prs_tbl_pass_end_s0 = (prs_tbl_chunk_s0 ==
                              (prs_tbl_packed_s0 ? LAST_CHUNK_PACKED : LAST_CHUNK_UNPACKED));
  wire prs_tbl_last_quarter_s0 = (prs_tbl_quarter_s0 == LAST_QUARTER);
  wire prs_tbl_token_end_s0 = prs_tbl_pass_end_s0 && prs_tbl_last_quarter_s0;
  wire prs_tbl_tile_end_s0 = prs_tbl_token_end_s0 && (prs_tbl_token_s0 == prs_tbl_last_token_s0);
  wire prs_tbl_token_ready_s0 = (prs_tbl_tokens_s0 > {1'b0, prs_tbl_token_s0});
  wire prs_tbl_credit_ready_s0 = (prs_tbl_credits != {CREDIT_W{1'b0}});
  wire prs_tbl_issue_s0 = prs_tbl_active_s0 && (prs_tbl_gap_s0 == {GAP_W{1'b0}}) &&
                          (!prs_tbl_pass_first_s0 ||
                           (prs_tbl_token_ready_s0 && prs_tbl_credit_ready_s0));
  wire prs_tbl_take_s0 = prs_tbl_issue_s0 && prs_tbl_pass_first_s0;

  // Bytes past K are dropped here, and a chunk that starts past K is not read.
  wire prs_tbl_read_s0 = !prs_tbl_remain_s0[REMAIN_W-1] && (prs_tbl_remain_s0 != {REMAIN_W{1'b0}});
  wire prs_tbl_full_s0 = (prs_tbl_remain_s0 >= CHUNK_STEP);
  wire [COUNT_W-1:0] prs_tbl_count_s0 = !prs_tbl_read_s0 ? {COUNT_W{1'b0}} :
                                         prs_tbl_full_s0 ? FULL_COUNT :
                                         prs_tbl_remain_s0[COUNT_W-1:0];

  wire [SP_BYTES_W-1:0] prs_tbl_next_offset_s0 = prs_tbl_token_offset_s0 + {1'b0, prs_tbl_k_s0};
  wire [SP_ADDR_W-1:0] prs_tbl_next_pass_addr_s0 = prs_tbl_pass_addr_s0 + prs_tbl_k_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_active_s0       <= 1'b0;
      prs_tbl_slot_s0         <= 1'b0;
      prs_tbl_packed_s0       <= 1'b0;
      prs_tbl_job_last_s0     <= 1'b0;
      prs_tbl_last_token_s0   <= {TOKEN_W{1'b0}};
      prs_tbl_k_s0            <= {K_W{1'b0}};
      prs_tbl_kw_s0           <= {KW_W{1'b0}};
      prs_tbl_token_s0        <= {TOKEN_W{1'b0}};
      prs_tbl_token_offset_s0 <= {SP_BYTES_W{1'b0}};
      prs_tbl_pass_addr_s0    <= {SP_ADDR_W{1'b0}};
      prs_tbl_quarter_s0      <= {QUARTER_W{1'b0}};
      prs_tbl_chunk_s0        <= {CHUNK_IDX_W{1'b0}};
    end else if (prs_seq_flush) begin
      prs_tbl_active_s0       <= 1'b0;
      prs_tbl_slot_s0         <= 1'b0;
      prs_tbl_packed_s0       <= 1'b0;
      prs_tbl_job_last_s0     <= 1'b0;
      prs_tbl_last_token_s0   <= {TOKEN_W{1'b0}};
      prs_tbl_k_s0            <= {K_W{1'b0}};
      prs_tbl_kw_s0           <= {KW_W{1'b0}};
      prs_tbl_token_s0        <= {TOKEN_W{1'b0}};
      prs_tbl_token_offset_s0 <= {SP_BYTES_W{1'b0}};
      prs_tbl_pass_addr_s0    <= {SP_ADDR_W{1'b0}};
      prs_tbl_quarter_s0      <= {QUARTER_W{1'b0}};
      prs_tbl_chunk_s0        <= {CHUNK_IDX_W{1'b0}};
    end else if (prs_tbl_cmd_load) begin
      prs_tbl_active_s0       <= 1'b1;
      prs_tbl_slot_s0         <= prs_tbl_cmd_slot;
      prs_tbl_packed_s0       <= prs_tbl_cmd_packed;
      prs_tbl_job_last_s0     <= prs_tbl_cmd_job_last;
      prs_tbl_last_token_s0   <= prs_tbl_cmd_last_token;
      prs_tbl_k_s0            <= prs_tbl_job_k;
      prs_tbl_kw_s0           <= prs_tbl_cmd_kw;
      prs_tbl_token_s0        <= {TOKEN_W{1'b0}};
      prs_tbl_token_offset_s0 <= {SP_BYTES_W{1'b0}};
      prs_tbl_pass_addr_s0    <= prs_tbl_tile_addr;
      prs_tbl_quarter_s0      <= {QUARTER_W{1'b0}};
      prs_tbl_chunk_s0        <= {CHUNK_IDX_W{1'b0}};
    end else if (prs_tbl_issue_s0) begin
      if (prs_tbl_tile_end_s0) begin
        prs_tbl_active_s0  <= 1'b0;
        prs_tbl_quarter_s0 <= {QUARTER_W{1'b0}};
        prs_tbl_chunk_s0   <= {CHUNK_IDX_W{1'b0}};
      end else if (prs_tbl_token_end_s0) begin
        prs_tbl_token_s0        <= prs_tbl_token_s0 + 1'b1;
        prs_tbl_token_offset_s0 <= prs_tbl_next_offset_s0;
        prs_tbl_pass_addr_s0    <= prs_tbl_next_pass_addr_s0;
        prs_tbl_quarter_s0      <= {QUARTER_W{1'b0}};
        prs_tbl_chunk_s0        <= {CHUNK_IDX_W{1'b0}};
      end else if (prs_tbl_pass_end_s0) begin
        prs_tbl_quarter_s0 <= prs_tbl_quarter_s0 + 1'b1;
        prs_tbl_chunk_s0   <= {CHUNK_IDX_W{1'b0}};
      end else begin
        prs_tbl_chunk_s0 <= prs_tbl_chunk_s0 + 1'b1;
      end
    end
  end

  // ISSUE SPACING, BANKS AND CREDITS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_gap_s0  <= {GAP_W{1'b0}};
      prs_tbl_bank_s0 <= 1'b0;
      prs_tbl_credits <= BANK_CREDITS;
    end else if (prs_seq_flush) begin
      prs_tbl_gap_s0  <= {GAP_W{1'b0}};
      prs_tbl_bank_s0 <= 1'b0;
      prs_tbl_credits <= BANK_CREDITS;
    end else begin
      if (prs_tbl_issue_s0) begin
        prs_tbl_gap_s0 <= ISSUE_GAP;
      end else if (prs_tbl_gap_s0 != {GAP_W{1'b0}}) begin
        prs_tbl_gap_s0 <= prs_tbl_gap_s0 - 1'b1;
      end

      if (prs_tbl_issue_s0 && prs_tbl_pass_end_s0) begin
        prs_tbl_bank_s0 <= !prs_tbl_bank_s0;
      end

      prs_tbl_credits <= prs_tbl_credits + {{(CREDIT_W - 1) {1'b0}}, prs_lut_trel} -
          {{(CREDIT_W - 1) {1'b0}}, prs_tbl_take_s0};
    end
  end

  // READ REQUEST
  reg               prs_tbl_valid_s1;
  reg [COUNT_W-1:0] prs_tbl_count_s1;
  reg               prs_tbl_bank_s1;
  reg [ LANE_W-1:0] prs_tbl_lane_s1;
  reg               prs_tbl_rep_s1;
  reg               prs_tbl_done_s1;
  reg               prs_tbl_free_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_sp_rd_valid <= 1'b0;
      prs_tbl_sp_rd_addr  <= {SP_ADDR_W{1'b0}};
      prs_tbl_valid_s1    <= 1'b0;
      prs_tbl_count_s1    <= {COUNT_W{1'b0}};
      prs_tbl_bank_s1     <= 1'b0;
      prs_tbl_lane_s1     <= {LANE_W{1'b0}};
      prs_tbl_rep_s1      <= 1'b0;
      prs_tbl_done_s1     <= 1'b0;
      prs_tbl_free_s1     <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_tbl_sp_rd_valid <= 1'b0;
      prs_tbl_valid_s1    <= 1'b0;
      prs_tbl_done_s1     <= 1'b0;
      prs_tbl_free_s1     <= 1'b0;
    end else begin
      prs_tbl_sp_rd_valid <= prs_tbl_issue_s0 && prs_tbl_read_s0;
      prs_tbl_valid_s1    <= prs_tbl_issue_s0;
      prs_tbl_done_s1     <= prs_tbl_issue_s0 && prs_tbl_pass_end_s0;
      prs_tbl_free_s1     <= prs_tbl_issue_s0 && prs_tbl_tile_end_s0 && prs_tbl_job_last_s0;
      if (prs_tbl_issue_s0) begin
        prs_tbl_sp_rd_addr <= prs_tbl_chunk_addr_s0;
        prs_tbl_count_s1   <= prs_tbl_count_s0;
        prs_tbl_bank_s1    <= prs_tbl_bank_s0;
        prs_tbl_lane_s1    <= {prs_tbl_chunk_s0, {(LANE_W - CHUNK_IDX_W) {1'b0}}};
        prs_tbl_rep_s1     <= prs_tbl_packed_s0 && !QUARTERED;
      end
    end
  end

  // FREE COUNT
  // The byte count is set when the job's last read issues. Its pulse leaves
  // thirteen cycles later, and the next job needs at least 32 cycles to reach
  // its own last read, so one register serves the whole pipeline. The count
  // is rounded up to whole words in the next cycle, because the activation
  // unit reserves whole words for each job.
  wire [SP_BYTES_W-6:0] prs_tbl_free_words = prs_tbl_free_bytes[SP_BYTES_W-1:5] +
      {{(SP_BYTES_W - 6) {1'b0}}, (prs_tbl_free_bytes[4:0] != 5'd0)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_free_bytes <= {SP_BYTES_W{1'b0}};
    end else if (prs_seq_flush) begin
      prs_tbl_free_bytes <= {SP_BYTES_W{1'b0}};
    end else if (prs_tbl_issue_s0 && prs_tbl_tile_end_s0 && prs_tbl_job_last_s0) begin
      prs_tbl_free_bytes <= prs_tbl_next_offset_s0;
    end else if (prs_tbl_free_s1) begin
      prs_tbl_free_bytes <= {prs_tbl_free_words, 5'b00000};
    end
  end

  // READ LATENCY
  reg                    prs_tbl_valid_s2;
  reg  [CHUNK_BYTES-1:0] prs_tbl_mask_s2;
  reg                    prs_tbl_bank_s2;
  reg  [     LANE_W-1:0] prs_tbl_lane_s2;
  reg                    prs_tbl_rep_s2;
  reg                    prs_tbl_done_s2;
  reg                    prs_tbl_free_s2;

  reg                    prs_tbl_valid_s3;
  reg  [CHUNK_BYTES-1:0] prs_tbl_mask_s3;
  reg                    prs_tbl_bank_s3;
  reg  [     LANE_W-1:0] prs_tbl_lane_s3;
  reg                    prs_tbl_rep_s3;
  reg                    prs_tbl_done_s3;
  reg                    prs_tbl_free_s3;

  wire [CHUNK_BYTES-1:0] prs_tbl_mask_s1;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < CHUNK_BYTES; byte_index = byte_index + 1) begin : g_mask
      assign prs_tbl_mask_s1[byte_index] = (prs_tbl_count_s1 > byte_index);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_valid_s2 <= 1'b0;
      prs_tbl_bank_s2  <= 1'b0;
      prs_tbl_lane_s2  <= {LANE_W{1'b0}};
      prs_tbl_rep_s2   <= 1'b0;
      prs_tbl_done_s2  <= 1'b0;
      prs_tbl_free_s2  <= 1'b0;
      prs_tbl_valid_s3 <= 1'b0;
      prs_tbl_bank_s3  <= 1'b0;
      prs_tbl_lane_s3  <= {LANE_W{1'b0}};
      prs_tbl_rep_s3   <= 1'b0;
      prs_tbl_done_s3  <= 1'b0;
      prs_tbl_free_s3  <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_tbl_valid_s2 <= 1'b0;
      prs_tbl_done_s2  <= 1'b0;
      prs_tbl_free_s2  <= 1'b0;
      prs_tbl_valid_s3 <= 1'b0;
      prs_tbl_done_s3  <= 1'b0;
      prs_tbl_free_s3  <= 1'b0;
    end else begin
      prs_tbl_valid_s2 <= prs_tbl_valid_s1;
      prs_tbl_bank_s2  <= prs_tbl_bank_s1;
      prs_tbl_lane_s2  <= prs_tbl_lane_s1;
      prs_tbl_rep_s2   <= prs_tbl_rep_s1;
      prs_tbl_done_s2  <= prs_tbl_done_s1;
      prs_tbl_free_s2  <= prs_tbl_free_s1;
      prs_tbl_valid_s3 <= prs_tbl_valid_s2;
      prs_tbl_bank_s3  <= prs_tbl_bank_s2;
      prs_tbl_lane_s3  <= prs_tbl_lane_s2;
      prs_tbl_rep_s3   <= prs_tbl_rep_s2;
      prs_tbl_done_s3  <= prs_tbl_done_s2;
      prs_tbl_free_s3  <= prs_tbl_free_s2;
    end
  end

  always @(posedge clk) begin
    prs_tbl_mask_s2 <= prs_tbl_mask_s1;
    prs_tbl_mask_s3 <= prs_tbl_mask_s2;
  end

  // GROUP SELECT
  // The chunk register shifts one group out per cycle. Reads are eight
  // cycles apart, so a new chunk lands as the last group of the old one leaves.
  reg  [CHUNK_W-1:0] prs_tbl_chunk_s4;
  reg  [ LEFT_W-1:0] prs_tbl_left_s4;
  reg                prs_tbl_bank_s4;
  reg  [ LANE_W-1:0] prs_tbl_lane_s4;
  reg                prs_tbl_rep_s4;
  reg                prs_tbl_done_s4;
  reg                prs_tbl_free_s4;

  wire [CHUNK_W-1:0] prs_tbl_byte_mask_s3;

  generate
    for (byte_index = 0; byte_index < CHUNK_BYTES; byte_index = byte_index + 1) begin : g_byte
      assign prs_tbl_byte_mask_s3[byte_index*Q_W+:Q_W] = {Q_W{prs_tbl_mask_s3[byte_index]}};
    end
  endgenerate

  wire prs_tbl_group_valid_s4 = (prs_tbl_left_s4 != {LEFT_W{1'b0}});
  wire prs_tbl_group_last_s4 = (prs_tbl_left_s4 == {{(LEFT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_left_s4 <= {LEFT_W{1'b0}};
      prs_tbl_bank_s4 <= 1'b0;
      prs_tbl_lane_s4 <= {LANE_W{1'b0}};
      prs_tbl_rep_s4  <= 1'b0;
      prs_tbl_done_s4 <= 1'b0;
      prs_tbl_free_s4 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_tbl_left_s4 <= {LEFT_W{1'b0}};
      prs_tbl_done_s4 <= 1'b0;
      prs_tbl_free_s4 <= 1'b0;
    end else if (prs_tbl_valid_s3) begin
      prs_tbl_left_s4 <= GROUPS_PER_CHUNK;
      prs_tbl_bank_s4 <= prs_tbl_bank_s3;
      prs_tbl_lane_s4 <= prs_tbl_lane_s3;
      prs_tbl_rep_s4  <= prs_tbl_rep_s3;
      prs_tbl_done_s4 <= prs_tbl_done_s3;
      prs_tbl_free_s4 <= prs_tbl_free_s3;
    end else if (prs_tbl_group_valid_s4) begin
      prs_tbl_left_s4 <= prs_tbl_left_s4 - 1'b1;
      prs_tbl_lane_s4 <= prs_tbl_lane_s4 + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (prs_tbl_valid_s3) begin
      prs_tbl_chunk_s4 <= prs_act_sp_rd_data & prs_tbl_byte_mask_s3;
    end else if (prs_tbl_group_valid_s4) begin
      prs_tbl_chunk_s4 <= {{GROUP_W{1'b0}}, prs_tbl_chunk_s4[CHUNK_W-1:GROUP_W]};
    end
  end

  // SLICE VALUES (BUILD R)
  // The correction unit gets every chunk as it is read, with the slice chunk
  // number and, on the last chunk of the last quarter, the end of the token.
  generate
    if (BUILD_R != 0) begin : g_qs
      reg [CHUNK_IDX_W-1:0] prs_tbl_qs_chunk_s1;
      reg [CHUNK_IDX_W-1:0] prs_tbl_qs_chunk_s2;
      reg [CHUNK_IDX_W-1:0] prs_tbl_qs_chunk_s3;
      reg                   prs_tbl_qs_last_s1;
      reg                   prs_tbl_qs_last_s2;
      reg                   prs_tbl_qs_last_s3;
      reg                   prs_tbl_qs_valid_s4;
      reg [CHUNK_IDX_W-1:0] prs_tbl_qs_chunk_s4;
      reg [    CHUNK_W-1:0] prs_tbl_qs_data_s4;
      reg                   prs_tbl_qs_last_s4;

      always @(posedge clk) begin
        if (prs_tbl_issue_s0) begin
          prs_tbl_qs_chunk_s1 <= prs_tbl_slice_chunk_s0;
          prs_tbl_qs_last_s1  <= prs_tbl_token_end_s0;
        end
        prs_tbl_qs_chunk_s2 <= prs_tbl_qs_chunk_s1;
        prs_tbl_qs_last_s2  <= prs_tbl_qs_last_s1;
        prs_tbl_qs_chunk_s3 <= prs_tbl_qs_chunk_s2;
        prs_tbl_qs_last_s3  <= prs_tbl_qs_last_s2;
        if (prs_tbl_valid_s3) begin
          prs_tbl_qs_chunk_s4 <= prs_tbl_qs_chunk_s3;
          prs_tbl_qs_data_s4  <= prs_act_sp_rd_data & prs_tbl_byte_mask_s3;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prs_tbl_qs_valid_s4 <= 1'b0;
          prs_tbl_qs_last_s4  <= 1'b0;
        end else if (prs_seq_flush) begin
          prs_tbl_qs_valid_s4 <= 1'b0;
          prs_tbl_qs_last_s4  <= 1'b0;
        end else begin
          prs_tbl_qs_valid_s4 <= prs_tbl_valid_s3;
          prs_tbl_qs_last_s4  <= prs_tbl_valid_s3 && prs_tbl_qs_last_s3;
        end
      end

      assign prs_tbl_qs_valid = prs_tbl_qs_valid_s4;
      assign prs_tbl_qs_chunk = prs_tbl_qs_chunk_s4;
      assign prs_tbl_qs_data  = prs_tbl_qs_data_s4;
      assign prs_tbl_qs_last  = prs_tbl_qs_last_s4;
    end else begin : g_no_qs
      assign prs_tbl_qs_valid = 1'b0;
      assign prs_tbl_qs_chunk = {CHUNK_IDX_W{1'b0}};
      assign prs_tbl_qs_data  = {CHUNK_W{1'b0}};
      assign prs_tbl_qs_last  = 1'b0;
    end
  endgenerate

  // ENTRIES
  // The array takes tables in the order they complete and has no use for the
  // bank, so it stays inside for the bound checker.
  reg              prs_tbl_valid_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  reg              prs_tbl_bank_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LANE_W-1:0] prs_tbl_lane_s5;
  reg              prs_tbl_rep_s5;
  reg              prs_tbl_done_s5;
  reg              prs_tbl_free_s5;

  prs_tbl_entries u_entries (
      .clk            (clk),
      .prs_tbl_q_s4   (prs_tbl_chunk_s4[GROUP_W-1:0]),
      .prs_tbl_data_s6(prs_tbl_tw_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_tbl_valid_s5   <= 1'b0;
      prs_tbl_bank_s5    <= 1'b0;
      prs_tbl_lane_s5    <= {LANE_W{1'b0}};
      prs_tbl_rep_s5     <= 1'b0;
      prs_tbl_done_s5    <= 1'b0;
      prs_tbl_free_s5    <= 1'b0;
      prs_tbl_tw_valid   <= 1'b0;
      prs_tbl_tw_lane    <= {LANE_W{1'b0}};
      prs_tbl_tw_rep     <= 1'b0;
      prs_tbl_tdone      <= 1'b0;
      prs_tbl_free_valid <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_tbl_valid_s5   <= 1'b0;
      prs_tbl_done_s5    <= 1'b0;
      prs_tbl_free_s5    <= 1'b0;
      prs_tbl_tw_valid   <= 1'b0;
      prs_tbl_tdone      <= 1'b0;
      prs_tbl_free_valid <= 1'b0;
    end else begin
      prs_tbl_valid_s5   <= prs_tbl_group_valid_s4;
      prs_tbl_bank_s5    <= prs_tbl_bank_s4;
      prs_tbl_lane_s5    <= prs_tbl_lane_s4;
      prs_tbl_rep_s5     <= prs_tbl_rep_s4;
      prs_tbl_done_s5    <= prs_tbl_group_valid_s4 && prs_tbl_group_last_s4 && prs_tbl_done_s4;
      prs_tbl_free_s5    <= prs_tbl_group_valid_s4 && prs_tbl_group_last_s4 && prs_tbl_free_s4;
      prs_tbl_tw_valid   <= prs_tbl_valid_s5;
      prs_tbl_tw_lane    <= prs_tbl_lane_s5;
      prs_tbl_tw_rep     <= prs_tbl_rep_s5;
      prs_tbl_tdone      <= prs_tbl_done_s5;
      prs_tbl_free_valid <= prs_tbl_free_s5;
    end
  end

endmodule
