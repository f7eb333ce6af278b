// Activation unit: per-token INT8 quantization into the scratchpad.
module prs_act (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_act_valid,
    prs_act_cmd_ready,
    prs_seq_act_slot,
    prs_act_ar_valid,
    prs_seq_act_ar_ready,
    prs_act_ar_addr,
    prs_act_ar_len,
    prs_seq_act_r_valid,
    prs_seq_act_r_data,
    prs_seq_act_r_resp,
    prs_seq_act_r_last,
    prs_act_st_valid,
    prs_act_st_slot,
    prs_act_st_code,
    prs_act_st_loc,
    prs_act_base,
    prs_act_tokens,
    prs_act_absmax,
    prs_act_tsum,
    prs_tbl_sp_rd_valid,
    prs_tbl_sp_rd_addr,
    prs_act_sp_rd_data,
    prs_tbl_free_valid,
    prs_tbl_free_bytes,
    prs_seq_flush_req,
    prs_seq_flush,
    prs_act_idle
);

  /* verilator lint_off UNUSEDPARAM */  // the unit is the same in both builds
  parameter integer BUILD_R = 0;
  /* verilator lint_on UNUSEDPARAM */
  parameter integer ADDR_W = 40;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `undef PRS_DEFS_VH
  `include "prs_defs.vh"
  `undef PRS_CMD_VH
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_TOKENS = 2 * PRS_MAX_BATCH;
  localparam integer TOKEN_W = 3;
  localparam integer BEAT_W = 10;
  localparam integer LEN_W = 4;
  localparam integer NLAST_W = 6;
  localparam integer Q_BEAT_W = 256;

  input wire clk;
  input wire rst_n;
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  input wire prs_seq_act_valid;
  output wire prs_act_cmd_ready;
  input wire prs_seq_act_slot;
  output wire prs_act_ar_valid;
  input wire prs_seq_act_ar_ready;
  output wire [ADDR_W-1:0] prs_act_ar_addr;
  output wire [7:0] prs_act_ar_len;
  input wire prs_seq_act_r_valid;
  input wire [PRS_BEAT_W-1:0] prs_seq_act_r_data;
  input wire [1:0] prs_seq_act_r_resp;
  /* verilator lint_off UNUSEDSIGNAL */  // bursts are counted from their tags, the checker compares
  input wire prs_seq_act_r_last;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire prs_act_st_valid;
  output wire prs_act_st_slot;
  output wire [7:0] prs_act_st_code;
  output wire [ADDR_W-1:0] prs_act_st_loc;
  output wire [2*16-1:0] prs_act_base;
  output wire [2*4-1:0] prs_act_tokens;
  output wire [SLOT_TOKENS*16-1:0] prs_act_absmax;
  output wire [SLOT_TOKENS*24-1:0] prs_act_tsum;
  input wire prs_tbl_sp_rd_valid;
  input wire [15:0] prs_tbl_sp_rd_addr;
  output wire [255:0] prs_act_sp_rd_data;
  input wire prs_tbl_free_valid;
  input wire [16:0] prs_tbl_free_bytes;
  input wire prs_seq_flush_req;
  input wire prs_seq_flush;
  output wire prs_act_idle;

  // INTERNAL STREAMS
  wire                   prs_act_accept;
  wire [            3:0] prs_act_accept_batch;
  wire [           14:0] prs_act_accept_k;
  wire                   prs_act_tag_pop;
  wire [     ADDR_W-1:0] prs_act_tag_addr;
  wire [      LEN_W-1:0] prs_act_tag_len;
  wire [     BEAT_W-1:0] prs_act_tag_beat;
  wire [    TOKEN_W-1:0] prs_act_tag_token;
  wire                   prs_act_tag_slot;
  wire                   prs_act_tag_pass;
  wire                   prs_act_tag_tlast;
  wire                   prs_act_tag_jlast;
  wire [    NLAST_W-1:0] prs_act_tag_nlast;
  wire                   prs_act_halt;
  wire                   prs_act_quant_valid_s3;
  wire [ PRS_BEAT_W-1:0] prs_act_data_s3;
  wire [           31:0] prs_act_mask_s3;
  wire                   prs_act_slot_s3;
  wire [    TOKEN_W-1:0] prs_act_token_s3;
  wire                   prs_act_first_s3;
  wire                   prs_act_tlast_s3;
  wire                   prs_act_q_valid_s10;
  wire [   Q_BEAT_W-1:0] prs_act_q_s10;
  wire                   prs_act_chunk_valid;
  wire                   prs_act_chunk_ready;
  wire [   Q_BEAT_W-1:0] prs_act_chunk_data;
  wire                   prs_act_wr_req;
  wire [           10:0] prs_act_wr_word;
  wire [   Q_BEAT_W-1:0] prs_act_wr_data;
  wire                   prs_act_wr_grant;

  // CHECKER VIEW
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker only
  wire                   prs_act_tag_valid;
  wire [           16:0] prs_act_occupancy;
  wire [           15:0] prs_act_head;
  wire [SLOT_TOKENS-1:0] prs_act_absmax_done;
  wire [SLOT_TOKENS-1:0] prs_act_tsum_done;
  wire [            9:0] prs_act_qbuf_count;
  wire [           15:0] prs_act_wr_ptr;
  wire [            5:0] prs_act_wr_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ ISSUE
  prs_act_fetch #(
      .ADDR_W(ADDR_W)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_seq_job_info    (prs_seq_job_info),
      .prs_seq_act_valid   (prs_seq_act_valid),
      .prs_act_cmd_ready   (prs_act_cmd_ready),
      .prs_seq_act_slot    (prs_seq_act_slot),
      .prs_act_accept      (prs_act_accept),
      .prs_act_accept_batch(prs_act_accept_batch),
      .prs_act_accept_k    (prs_act_accept_k),
      .prs_act_ar_valid    (prs_act_ar_valid),
      .prs_seq_act_ar_ready(prs_seq_act_ar_ready),
      .prs_act_ar_addr     (prs_act_ar_addr),
      .prs_act_ar_len      (prs_act_ar_len),
      .prs_act_tag_valid   (prs_act_tag_valid),
      .prs_act_tag_pop     (prs_act_tag_pop),
      .prs_act_tag_addr    (prs_act_tag_addr),
      .prs_act_tag_len     (prs_act_tag_len),
      .prs_act_tag_beat    (prs_act_tag_beat),
      .prs_act_tag_token   (prs_act_tag_token),
      .prs_act_tag_slot    (prs_act_tag_slot),
      .prs_act_tag_pass    (prs_act_tag_pass),
      .prs_act_tag_tlast   (prs_act_tag_tlast),
      .prs_act_tag_jlast   (prs_act_tag_jlast),
      .prs_act_tag_nlast   (prs_act_tag_nlast),
      .prs_act_base        (prs_act_base),
      .prs_act_occupancy   (prs_act_occupancy),
      .prs_act_head        (prs_act_head),
      .prs_tbl_free_valid  (prs_tbl_free_valid),
      .prs_tbl_free_bytes  (prs_tbl_free_bytes),
      .prs_act_qbuf_pop    (prs_act_chunk_ready),
      .prs_act_halt        (prs_act_halt),
      .prs_seq_flush_req   (prs_seq_flush_req),
      .prs_seq_flush       (prs_seq_flush),
      .prs_act_idle        (prs_act_idle)
  );

  // CHECKS AND ABSMAX
  prs_act_absmax #(
      .ADDR_W(ADDR_W)
  ) u_absmax (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prs_seq_act_r_valid   (prs_seq_act_r_valid),
      .prs_seq_act_r_data    (prs_seq_act_r_data),
      .prs_seq_act_r_resp    (prs_seq_act_r_resp),
      .prs_act_tag_pop       (prs_act_tag_pop),
      .prs_act_tag_addr      (prs_act_tag_addr),
      .prs_act_tag_len       (prs_act_tag_len),
      .prs_act_tag_beat      (prs_act_tag_beat),
      .prs_act_tag_token     (prs_act_tag_token),
      .prs_act_tag_slot      (prs_act_tag_slot),
      .prs_act_tag_pass      (prs_act_tag_pass),
      .prs_act_tag_tlast     (prs_act_tag_tlast),
      .prs_act_tag_jlast     (prs_act_tag_jlast),
      .prs_act_tag_nlast     (prs_act_tag_nlast),
      .prs_act_accept        (prs_act_accept),
      .prs_seq_act_slot      (prs_seq_act_slot),
      .prs_act_quant_valid_s3(prs_act_quant_valid_s3),
      .prs_act_data_s3       (prs_act_data_s3),
      .prs_act_mask_s3       (prs_act_mask_s3),
      .prs_act_slot_s3       (prs_act_slot_s3),
      .prs_act_token_s3      (prs_act_token_s3),
      .prs_act_first_s3      (prs_act_first_s3),
      .prs_act_tlast_s3      (prs_act_tlast_s3),
      .prs_act_absmax        (prs_act_absmax),
      .prs_act_absmax_done   (prs_act_absmax_done),
      .prs_act_st_valid      (prs_act_st_valid),
      .prs_act_st_slot       (prs_act_st_slot),
      .prs_act_st_code       (prs_act_st_code),
      .prs_act_st_loc        (prs_act_st_loc),
      .prs_act_halt          (prs_act_halt),
      .prs_seq_flush_req     (prs_seq_flush_req),
      .prs_seq_flush         (prs_seq_flush)
  );

  // QUANTIZE
  prs_act_quant u_quant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prs_act_quant_valid_s3(prs_act_quant_valid_s3),
      .prs_act_data_s3       (prs_act_data_s3),
      .prs_act_mask_s3       (prs_act_mask_s3),
      .prs_act_slot_s3       (prs_act_slot_s3),
      .prs_act_token_s3      (prs_act_token_s3),
      .prs_act_first_s3      (prs_act_first_s3),
      .prs_act_tlast_s3      (prs_act_tlast_s3),
      .prs_act_absmax        (prs_act_absmax),
      .prs_act_q_valid_s10   (prs_act_q_valid_s10),
      .prs_act_q_s10         (prs_act_q_s10),
      .prs_act_tsum          (prs_act_tsum),
      .prs_act_tsum_done     (prs_act_tsum_done),
      .prs_act_accept        (prs_act_accept),
      .prs_seq_act_slot      (prs_seq_act_slot),
      .prs_seq_flush         (prs_seq_flush)
  );

  // Q BUFFER
  prs_act_qbuf #(
      .WIDTH(Q_BEAT_W)
  ) u_qbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (prs_seq_flush),
      .push_valid(prs_act_q_valid_s10),
      .push_data (prs_act_q_s10),
      .pop_valid (prs_act_chunk_valid),
      .pop_ready (prs_act_chunk_ready),
      .pop_data  (prs_act_chunk_data),
      .ram_count (prs_act_qbuf_count)
  );

  // WRITER
  prs_act_pack u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .prs_act_accept      (prs_act_accept),
      .prs_seq_act_slot    (prs_seq_act_slot),
      .prs_act_accept_batch(prs_act_accept_batch),
      .prs_act_accept_k    (prs_act_accept_k),
      .prs_act_chunk_valid (prs_act_chunk_valid),
      .prs_act_chunk_ready (prs_act_chunk_ready),
      .prs_act_chunk_data  (prs_act_chunk_data),
      .prs_act_wr_req      (prs_act_wr_req),
      .prs_act_wr_word     (prs_act_wr_word),
      .prs_act_wr_data     (prs_act_wr_data),
      .prs_act_wr_grant    (prs_act_wr_grant),
      .prs_act_wr_ptr      (prs_act_wr_ptr),
      .prs_act_wr_bytes    (prs_act_wr_bytes),
      .prs_act_tokens      (prs_act_tokens),
      .prs_seq_flush       (prs_seq_flush)
  );

  // SCRATCHPAD
  prs_act_spad u_spad (
      .clk                (clk),
      .rst_n              (rst_n),
      .prs_tbl_sp_rd_valid(prs_tbl_sp_rd_valid),
      .prs_tbl_sp_rd_addr (prs_tbl_sp_rd_addr),
      .prs_act_sp_rd_data (prs_act_sp_rd_data),
      .prs_act_wr_req     (prs_act_wr_req),
      .prs_act_wr_word    (prs_act_wr_word),
      .prs_act_wr_data    (prs_act_wr_data),
      .prs_act_wr_grant   (prs_act_wr_grant)
  );

endmodule
