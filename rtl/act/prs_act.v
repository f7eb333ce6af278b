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
  parameter integer LANES = 96;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_TOKENS = 2 * PRS_MAX_BATCH;
  localparam integer TOKEN_W = 3;
  localparam integer BEAT_W = 10;
  localparam integer LEN_W = 4;
  localparam integer NLAST_W = 6;
  localparam integer VALUES = LANES / 3;  // quantized per cycle
  localparam integer Q_GROUP_W = 8 * VALUES;
  localparam integer BUF_DEPTH = (VALUES == 32) ? 512 : 256;
  localparam integer Q_FIFO_DEPTH = 10;  // covers the eight stages from the buffer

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
  wire [           14:0] prs_act_accept_k_minus_1;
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
  /* verilator lint_off UNUSEDSIGNAL */  // with 24 lanes the beat buffer finds these itself
  wire [           31:0] prs_act_mask_s3;
  wire                   prs_act_slot_s3;
  wire [    TOKEN_W-1:0] prs_act_token_s3;
  wire                   prs_act_first_s3;
  wire                   prs_act_tlast_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   prs_act_group_valid;
  wire [  VALUES*16-1:0] prs_act_group_data;
  wire [     VALUES-1:0] prs_act_group_mask;
  wire                   prs_act_group_slot;
  wire [    TOKEN_W-1:0] prs_act_group_token;
  wire                   prs_act_group_first;
  wire                   prs_act_group_tlast;
  wire                   prs_act_q_valid_s10;
  wire [  Q_GROUP_W-1:0] prs_act_q_s10;
  wire                   prs_act_buf_pop;
  wire                   prs_act_chunk_valid;
  wire                   prs_act_chunk_ready;
  wire [  Q_GROUP_W-1:0] prs_act_chunk_data;
  wire                   prs_act_wr_req;
  wire [           10:0] prs_act_wr_word;
  wire [          255:0] prs_act_wr_data;
  wire                   prs_act_wr_grant;

  // CHECKER VIEW
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker only
  wire                   prs_act_tag_valid;
  wire [           16:0] prs_act_occupancy;
  wire [           15:0] prs_act_head;
  wire [SLOT_TOKENS-1:0] prs_act_absmax_done;
  wire [SLOT_TOKENS-1:0] prs_act_tsum_done;
  wire                   prs_act_buf_push;
  wire [            9:0] prs_act_buf_count;
  wire                   prs_act_q_push;
  wire                   prs_act_q_room;
  wire [           15:0] prs_act_wr_ptr;
  wire [            5:0] prs_act_wr_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ ISSUE
  prs_act_fetch #(
      .ADDR_W   (ADDR_W),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .prs_seq_job_info        (prs_seq_job_info),
      .prs_seq_act_valid       (prs_seq_act_valid),
      .prs_act_cmd_ready       (prs_act_cmd_ready),
      .prs_seq_act_slot        (prs_seq_act_slot),
      .prs_act_accept          (prs_act_accept),
      .prs_act_accept_batch    (prs_act_accept_batch),
      .prs_act_accept_k_minus_1(prs_act_accept_k_minus_1),
      .prs_act_ar_valid        (prs_act_ar_valid),
      .prs_seq_act_ar_ready    (prs_seq_act_ar_ready),
      .prs_act_ar_addr         (prs_act_ar_addr),
      .prs_act_ar_len          (prs_act_ar_len),
      .prs_act_tag_valid       (prs_act_tag_valid),
      .prs_act_tag_pop         (prs_act_tag_pop),
      .prs_act_tag_addr        (prs_act_tag_addr),
      .prs_act_tag_len         (prs_act_tag_len),
      .prs_act_tag_beat        (prs_act_tag_beat),
      .prs_act_tag_token       (prs_act_tag_token),
      .prs_act_tag_slot        (prs_act_tag_slot),
      .prs_act_tag_pass        (prs_act_tag_pass),
      .prs_act_tag_tlast       (prs_act_tag_tlast),
      .prs_act_tag_jlast       (prs_act_tag_jlast),
      .prs_act_tag_nlast       (prs_act_tag_nlast),
      .prs_act_base            (prs_act_base),
      .prs_act_occupancy       (prs_act_occupancy),
      .prs_act_head            (prs_act_head),
      .prs_tbl_free_valid      (prs_tbl_free_valid),
      .prs_tbl_free_bytes      (prs_tbl_free_bytes),
      .prs_act_buf_pop         (prs_act_buf_pop),
      .prs_act_halt            (prs_act_halt),
      .prs_seq_flush_req       (prs_seq_flush_req),
      .prs_seq_flush           (prs_seq_flush),
      .prs_act_idle            (prs_act_idle)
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
  // With 96 lanes a whole beat is quantized per cycle and its q values are
  // buffered ahead of the writer. With 24 lanes the checked beats are
  // buffered instead and eight values a cycle are quantized, no more than a
  // small FIFO behind the quantizer can take.
  generate
    if (VALUES == 32) begin : g_beat
      assign prs_act_group_valid = prs_act_quant_valid_s3;
      assign prs_act_group_data  = prs_act_data_s3;
      assign prs_act_group_mask  = prs_act_mask_s3;
      assign prs_act_group_slot  = prs_act_slot_s3;
      assign prs_act_group_token = prs_act_token_s3;
      assign prs_act_group_first = prs_act_first_s3;
      assign prs_act_group_tlast = prs_act_tlast_s3;
      assign prs_act_buf_push    = prs_act_q_valid_s10;
      assign prs_act_buf_pop     = prs_act_chunk_ready;
      assign prs_act_q_push      = prs_act_q_valid_s10;
      assign prs_act_q_room      = (prs_act_buf_count < BUF_DEPTH[9:0]);

      prs_act_qbuf #(
          .WIDTH(Q_GROUP_W)
      ) u_qbuf (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (prs_seq_flush),
          .push_valid(prs_act_q_valid_s10),
          .push_data (prs_act_q_s10),
          .pop_valid (prs_act_chunk_valid),
          .pop_ready (prs_act_chunk_ready),
          .pop_data  (prs_act_chunk_data),
          .ram_count (prs_act_buf_count)
      );
    end else begin : g_group
      reg [3:0] in_flight;  // groups inside the quantizer
      wire [3:0] fifo_count;
      wire room = ({1'b0, in_flight} + {1'b0, fifo_count}) < Q_FIFO_DEPTH[4:0];
      wire [8:0] raw_count;
      wire fifo_ready;

      assign prs_act_q_room    = fifo_ready;
      assign prs_act_buf_push  = prs_act_quant_valid_s3;
      assign prs_act_buf_count = {1'b0, raw_count};

      prs_act_rbuf u_rbuf (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .clear                   (prs_seq_flush),
          .push_valid              (prs_act_quant_valid_s3),
          .push_data               (prs_act_data_s3),
          .prs_act_accept          (prs_act_accept),
          .prs_seq_act_slot        (prs_seq_act_slot),
          .prs_act_accept_batch    (prs_act_accept_batch),
          .prs_act_accept_k_minus_1(prs_act_accept_k_minus_1),
          .room                    (room),
          .group_valid             (prs_act_group_valid),
          .group_data              (prs_act_group_data),
          .group_mask              (prs_act_group_mask),
          .group_slot              (prs_act_group_slot),
          .group_token             (prs_act_group_token),
          .group_first             (prs_act_group_first),
          .group_tlast             (prs_act_group_tlast),
          .pop                     (prs_act_buf_pop),
          .count                   (raw_count)
      );

      // One more stage ahead of the FIFO keeps the token's sum ahead of its
      // count, as the q buffer does with 96 lanes.
      reg prs_act_q_valid_s11;
      wire [Q_GROUP_W-1:0] prs_act_q_s11;

      prs_gated_reg #(
          .WIDTH(Q_GROUP_W)
      ) u_q_s11 (
          .clk (clk),
          .load(prs_act_q_valid_s10),
          .d   (prs_act_q_s10),
          .q   (prs_act_q_s11)
      );

      assign prs_act_q_push = prs_act_q_valid_s11;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prs_act_q_valid_s11 <= 1'b0;
          in_flight           <= 4'd0;
        end else if (prs_seq_flush) begin
          prs_act_q_valid_s11 <= 1'b0;
          in_flight           <= 4'd0;
        end else begin
          prs_act_q_valid_s11 <= prs_act_q_valid_s10;
          in_flight <= in_flight + {3'd0, prs_act_group_valid} - {3'd0, prs_act_q_valid_s11};
        end
      end

      prs_fifo #(
          .WIDTH(Q_GROUP_W),
          .DEPTH(Q_FIFO_DEPTH),
          .CNT_W(4)
      ) u_q_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (prs_seq_flush),
          .in_valid (prs_act_q_valid_s11),
          .in_ready (fifo_ready),
          .in_data  (prs_act_q_s11),
          .out_valid(prs_act_chunk_valid),
          .out_ready(prs_act_chunk_ready),
          .out_data (prs_act_chunk_data),
          .count    (fifo_count)
      );
    end
  endgenerate

  prs_act_quant #(
      .VALUES(VALUES)
  ) u_quant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prs_act_quant_valid_s3(prs_act_group_valid),
      .prs_act_data_s3       (prs_act_group_data),
      .prs_act_mask_s3       (prs_act_group_mask),
      .prs_act_slot_s3       (prs_act_group_slot),
      .prs_act_token_s3      (prs_act_group_token),
      .prs_act_first_s3      (prs_act_group_first),
      .prs_act_tlast_s3      (prs_act_group_tlast),
      .prs_act_absmax        (prs_act_absmax),
      .prs_act_q_valid_s10   (prs_act_q_valid_s10),
      .prs_act_q_s10         (prs_act_q_s10),
      .prs_act_tsum          (prs_act_tsum),
      .prs_act_tsum_done     (prs_act_tsum_done),
      .prs_act_accept        (prs_act_accept),
      .prs_seq_act_slot      (prs_seq_act_slot),
      .prs_seq_flush         (prs_seq_flush)
  );

  // WRITER
  prs_act_pack #(
      .CHUNK_BYTES(VALUES)
  ) u_pack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .prs_act_accept          (prs_act_accept),
      .prs_seq_act_slot        (prs_seq_act_slot),
      .prs_act_accept_batch    (prs_act_accept_batch),
      .prs_act_accept_k_minus_1(prs_act_accept_k_minus_1),
      .prs_act_chunk_valid     (prs_act_chunk_valid),
      .prs_act_chunk_ready     (prs_act_chunk_ready),
      .prs_act_chunk_data      (prs_act_chunk_data),
      .prs_act_wr_req          (prs_act_wr_req),
      .prs_act_wr_word         (prs_act_wr_word),
      .prs_act_wr_data         (prs_act_wr_data),
      .prs_act_wr_grant        (prs_act_wr_grant),
      .prs_act_wr_ptr          (prs_act_wr_ptr),
      .prs_act_wr_bytes        (prs_act_wr_bytes),
      .prs_act_tokens          (prs_act_tokens),
      .prs_seq_flush           (prs_seq_flush)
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
