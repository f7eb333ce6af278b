// Perseus-NPU top level: ternary-weight matrix engine.
module prs_top #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96,
    parameter integer ADDR_W  = 40
) (
    input wire clk,
    input wire rst_n,

    // REGISTERS
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // WEIGHT PORT
    output wire [       1:0] m_axi_w_arid,
    output wire [ADDR_W-1:0] m_axi_w_araddr,
    output wire [       7:0] m_axi_w_arlen,
    output wire [       2:0] m_axi_w_arsize,
    output wire [       1:0] m_axi_w_arburst,
    output wire              m_axi_w_arvalid,
    input  wire              m_axi_w_arready,
    input  wire [       1:0] m_axi_w_rid,
    input  wire [     511:0] m_axi_w_rdata,
    input  wire [       1:0] m_axi_w_rresp,
    input  wire              m_axi_w_rlast,
    input  wire              m_axi_w_rvalid,
    output wire              m_axi_w_rready,

    // DATA PORT
    output wire [       0:0] m_axi_d_awid,
    output wire [ADDR_W-1:0] m_axi_d_awaddr,
    output wire [       7:0] m_axi_d_awlen,
    output wire [       2:0] m_axi_d_awsize,
    output wire [       1:0] m_axi_d_awburst,
    output wire              m_axi_d_awvalid,
    input  wire              m_axi_d_awready,
    output wire [     511:0] m_axi_d_wdata,
    output wire [      63:0] m_axi_d_wstrb,
    output wire              m_axi_d_wlast,
    output wire              m_axi_d_wvalid,
    input  wire              m_axi_d_wready,
    input  wire [       0:0] m_axi_d_bid,
    input  wire [       1:0] m_axi_d_bresp,
    input  wire              m_axi_d_bvalid,
    output wire              m_axi_d_bready,
    output wire [       0:0] m_axi_d_arid,
    output wire [ADDR_W-1:0] m_axi_d_araddr,
    output wire [       7:0] m_axi_d_arlen,
    output wire [       2:0] m_axi_d_arsize,
    output wire [       1:0] m_axi_d_arburst,
    output wire              m_axi_d_arvalid,
    input  wire              m_axi_d_arready,
    input  wire [       0:0] m_axi_d_rid,
    input  wire [     511:0] m_axi_d_rdata,
    input  wire [       1:0] m_axi_d_rresp,
    input  wire              m_axi_d_rlast,
    input  wire              m_axi_d_rvalid,
    output wire              m_axi_d_rready,

    output wire irq
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ACC_W = (BUILD_R != 0) ? PRS_ACC_W_R : PRS_ACC_W_D;

  // RESET RELEASE
  wire rst_sync_n;

  prs_sync_rst u_sync_rst (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // SEQUENCER SIGNALS
  wire [    2*PRS_JI_W-1:0] prs_seq_job_info;
  wire                      prs_seq_wf_valid;
  wire                      prs_seq_wf_slot;
  wire                      prs_seq_act_valid;
  wire                      prs_seq_act_slot;
  wire                      prs_seq_tc_dec_valid;
  wire [      PRS_TC_W-1:0] prs_seq_tc_dec;
  wire                      prs_seq_tc_tbl_valid;
  wire [      PRS_TC_W-1:0] prs_seq_tc_tbl;
  wire                      prs_seq_tc_lut_valid;
  wire [      PRS_TC_W-1:0] prs_seq_tc_lut;
  wire                      prs_seq_tc_dq_valid;
  wire [      PRS_TC_W-1:0] prs_seq_tc_dq;
  wire                      prs_seq_tc_cor_valid;
  wire [      PRS_TC_W-1:0] prs_seq_tc_cor;
  wire                      prs_seq_commit;
  wire                      prs_seq_flush_req;
  wire                      prs_seq_flush;
  wire                      prs_seq_act_ar_ready;
  wire                      prs_seq_act_r_valid;
  wire [             511:0] prs_seq_act_r_data;
  wire [               1:0] prs_seq_act_r_resp;
  wire                      prs_seq_act_r_last;
  wire                      prs_seq_dq_aw_ready;
  wire                      prs_seq_dq_w_ready;
  wire                      prs_seq_dq_b_valid;
  wire [               1:0] prs_seq_dq_b_resp;

  // WEIGHT FETCH SIGNALS
  wire                      prs_wf_cmd_ready;
  wire                      prs_wf_valid;
  wire [             511:0] prs_wf_data;
  wire [               1:0] prs_wf_resp;
  wire                      prs_wf_last;
  wire                      prs_wf_slot;
  wire                      prs_wf_idle;

  // DECODER SIGNALS
  wire                      prs_dec_tc_ready;
  wire                      prs_dec_wf_ready;
  wire                      prs_dec_lr_valid;
  wire [    PRS_LROW_W-1:0] prs_dec_lr_data;
  wire                      prs_dec_sc_valid;
  wire [             511:0] prs_dec_sc_data;
  wire                      prs_dec_of_valid;
  wire [             511:0] prs_dec_of_data;
  wire                      prs_dec_rs_valid;
  wire [             511:0] prs_dec_rs_data;
  wire                      prs_dec_st_valid;
  wire                      prs_dec_st_slot;
  wire [               7:0] prs_dec_st_code;
  wire [        ADDR_W-1:0] prs_dec_st_loc;

  // ACTIVATION SIGNALS
  wire                      prs_act_cmd_ready;
  wire                      prs_act_ar_valid;
  wire [        ADDR_W-1:0] prs_act_ar_addr;
  wire [               7:0] prs_act_ar_len;
  wire                      prs_act_st_valid;
  wire                      prs_act_st_slot;
  wire [               7:0] prs_act_st_code;
  wire [        ADDR_W-1:0] prs_act_st_loc;
  wire [          2*16-1:0] prs_act_base;
  wire [           2*4-1:0] prs_act_tokens;
  wire [        2*8*16-1:0] prs_act_absmax;
  wire [        2*8*24-1:0] prs_act_tsum;
  wire [             255:0] prs_act_sp_rd_data;
  wire                      prs_act_idle;

  // TABLE BUILDER SIGNALS
  wire                      prs_tbl_tc_ready;
  wire                      prs_tbl_sp_rd_valid;
  wire [              15:0] prs_tbl_sp_rd_addr;
  wire                      prs_tbl_free_valid;
  wire [              16:0] prs_tbl_free_bytes;
  wire                      prs_tbl_tw_valid;
  wire [               6:0] prs_tbl_tw_lane;
  wire                      prs_tbl_tw_rep;
  wire [PRS_TBL_DATA_W-1:0] prs_tbl_tw_data;
  wire                      prs_tbl_tdone;
  wire                      prs_tbl_qs_valid;
  wire [               3:0] prs_tbl_qs_chunk;
  wire [PRS_QS_CHUNK_W-1:0] prs_tbl_qs_data;
  wire                      prs_tbl_qs_last;

  // ARRAY SIGNALS
  wire                      prs_lut_tc_ready;
  wire                      prs_lut_lr_ready;
  wire                      prs_lut_trel;
  wire                      prs_lut_sp_valid;
  wire [               2:0] prs_lut_sp_mask;
  wire [       3*ACC_W-1:0] prs_lut_sp_value;
  wire [              23:0] prs_lut_sp_row;
  wire [               2:0] prs_lut_sp_token;
  wire                      prs_lut_sp_end;
  wire                      prs_lut_cv_ready;

  // DEQUANTIZE SIGNALS
  wire                      prs_dq_tc_ready;
  wire                      prs_dq_sc_ready;
  wire                      prs_dq_credit;
  wire                      prs_dq_aw_valid;
  wire [        ADDR_W-1:0] prs_dq_aw_addr;
  wire [               7:0] prs_dq_aw_len;
  wire                      prs_dq_w_valid;
  wire [             511:0] prs_dq_w_data;
  wire [              63:0] prs_dq_w_strb;
  wire                      prs_dq_w_last;
  wire                      prs_dq_st_valid;
  wire                      prs_dq_st_slot;
  wire [               7:0] prs_dq_st_code;
  wire [        ADDR_W-1:0] prs_dq_st_loc;
  wire                      prs_dq_idle;

  // CORRECTION SIGNALS
  wire                      prs_cor_tc_ready;
  wire                      prs_cor_of_ready;
  wire                      prs_cor_rs_ready;
  wire                      prs_cor_cv_valid;
  wire [       3*ACC_W-1:0] prs_cor_cv_data;

  // SEQUENCER AND REGISTERS
  prs_seq #(
      .BUILD_R(BUILD_R),
      .LANES  (LANES),
      .ADDR_W (ADDR_W)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .m_axi_d_awid        (m_axi_d_awid),
      .m_axi_d_awaddr      (m_axi_d_awaddr),
      .m_axi_d_awlen       (m_axi_d_awlen),
      .m_axi_d_awsize      (m_axi_d_awsize),
      .m_axi_d_awburst     (m_axi_d_awburst),
      .m_axi_d_awvalid     (m_axi_d_awvalid),
      .m_axi_d_awready     (m_axi_d_awready),
      .m_axi_d_wdata       (m_axi_d_wdata),
      .m_axi_d_wstrb       (m_axi_d_wstrb),
      .m_axi_d_wlast       (m_axi_d_wlast),
      .m_axi_d_wvalid      (m_axi_d_wvalid),
      .m_axi_d_wready      (m_axi_d_wready),
      .m_axi_d_bid         (m_axi_d_bid),
      .m_axi_d_bresp       (m_axi_d_bresp),
      .m_axi_d_bvalid      (m_axi_d_bvalid),
      .m_axi_d_bready      (m_axi_d_bready),
      .m_axi_d_arid        (m_axi_d_arid),
      .m_axi_d_araddr      (m_axi_d_araddr),
      .m_axi_d_arlen       (m_axi_d_arlen),
      .m_axi_d_arsize      (m_axi_d_arsize),
      .m_axi_d_arburst     (m_axi_d_arburst),
      .m_axi_d_arvalid     (m_axi_d_arvalid),
      .m_axi_d_arready     (m_axi_d_arready),
      .m_axi_d_rid         (m_axi_d_rid),
      .m_axi_d_rdata       (m_axi_d_rdata),
      .m_axi_d_rresp       (m_axi_d_rresp),
      .m_axi_d_rlast       (m_axi_d_rlast),
      .m_axi_d_rvalid      (m_axi_d_rvalid),
      .m_axi_d_rready      (m_axi_d_rready),
      .irq                 (irq),
      .prs_seq_job_info    (prs_seq_job_info),
      .prs_seq_wf_valid    (prs_seq_wf_valid),
      .prs_wf_cmd_ready    (prs_wf_cmd_ready),
      .prs_seq_wf_slot     (prs_seq_wf_slot),
      .prs_seq_act_valid   (prs_seq_act_valid),
      .prs_act_cmd_ready   (prs_act_cmd_ready),
      .prs_seq_act_slot    (prs_seq_act_slot),
      .prs_seq_tc_dec_valid(prs_seq_tc_dec_valid),
      .prs_dec_tc_ready    (prs_dec_tc_ready),
      .prs_seq_tc_dec      (prs_seq_tc_dec),
      .prs_seq_tc_tbl_valid(prs_seq_tc_tbl_valid),
      .prs_tbl_tc_ready    (prs_tbl_tc_ready),
      .prs_seq_tc_tbl      (prs_seq_tc_tbl),
      .prs_seq_tc_lut_valid(prs_seq_tc_lut_valid),
      .prs_lut_tc_ready    (prs_lut_tc_ready),
      .prs_seq_tc_lut      (prs_seq_tc_lut),
      .prs_seq_tc_dq_valid (prs_seq_tc_dq_valid),
      .prs_dq_tc_ready     (prs_dq_tc_ready),
      .prs_seq_tc_dq       (prs_seq_tc_dq),
      .prs_seq_tc_cor_valid(prs_seq_tc_cor_valid),
      .prs_cor_tc_ready    (prs_cor_tc_ready),
      .prs_seq_tc_cor      (prs_seq_tc_cor),
      .prs_seq_commit      (prs_seq_commit),
      .prs_seq_flush_req   (prs_seq_flush_req),
      .prs_seq_flush       (prs_seq_flush),
      .prs_act_st_valid    (prs_act_st_valid),
      .prs_act_st_slot     (prs_act_st_slot),
      .prs_act_st_code     (prs_act_st_code),
      .prs_act_st_loc      (prs_act_st_loc),
      .prs_dec_st_valid    (prs_dec_st_valid),
      .prs_dec_st_slot     (prs_dec_st_slot),
      .prs_dec_st_code     (prs_dec_st_code),
      .prs_dec_st_loc      (prs_dec_st_loc),
      .prs_dq_st_valid     (prs_dq_st_valid),
      .prs_dq_st_slot      (prs_dq_st_slot),
      .prs_dq_st_code      (prs_dq_st_code),
      .prs_dq_st_loc       (prs_dq_st_loc),
      .prs_wf_idle         (prs_wf_idle),
      .prs_act_idle        (prs_act_idle),
      .prs_dq_idle         (prs_dq_idle),
      .prs_act_ar_valid    (prs_act_ar_valid),
      .prs_act_ar_addr     (prs_act_ar_addr),
      .prs_act_ar_len      (prs_act_ar_len),
      .prs_seq_act_ar_ready(prs_seq_act_ar_ready),
      .prs_seq_act_r_valid (prs_seq_act_r_valid),
      .prs_seq_act_r_data  (prs_seq_act_r_data),
      .prs_seq_act_r_resp  (prs_seq_act_r_resp),
      .prs_seq_act_r_last  (prs_seq_act_r_last),
      .prs_dq_aw_valid     (prs_dq_aw_valid),
      .prs_dq_aw_addr      (prs_dq_aw_addr),
      .prs_dq_aw_len       (prs_dq_aw_len),
      .prs_dq_w_valid      (prs_dq_w_valid),
      .prs_dq_w_data       (prs_dq_w_data),
      .prs_dq_w_strb       (prs_dq_w_strb),
      .prs_dq_w_last       (prs_dq_w_last),
      .prs_seq_dq_aw_ready (prs_seq_dq_aw_ready),
      .prs_seq_dq_w_ready  (prs_seq_dq_w_ready),
      .prs_seq_dq_b_valid  (prs_seq_dq_b_valid),
      .prs_seq_dq_b_resp   (prs_seq_dq_b_resp)
  );

  // WEIGHT FETCH
  prs_wf #(
      .ADDR_W(ADDR_W)
  ) u_wf (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .prs_seq_job_info (prs_seq_job_info),
      .prs_seq_wf_valid (prs_seq_wf_valid),
      .prs_wf_cmd_ready (prs_wf_cmd_ready),
      .prs_seq_wf_slot  (prs_seq_wf_slot),
      .m_axi_w_arid     (m_axi_w_arid),
      .m_axi_w_araddr   (m_axi_w_araddr),
      .m_axi_w_arlen    (m_axi_w_arlen),
      .m_axi_w_arsize   (m_axi_w_arsize),
      .m_axi_w_arburst  (m_axi_w_arburst),
      .m_axi_w_arvalid  (m_axi_w_arvalid),
      .m_axi_w_arready  (m_axi_w_arready),
      .m_axi_w_rid      (m_axi_w_rid),
      .m_axi_w_rdata    (m_axi_w_rdata),
      .m_axi_w_rresp    (m_axi_w_rresp),
      .m_axi_w_rlast    (m_axi_w_rlast),
      .m_axi_w_rvalid   (m_axi_w_rvalid),
      .m_axi_w_rready   (m_axi_w_rready),
      .prs_wf_valid     (prs_wf_valid),
      .prs_dec_wf_ready (prs_dec_wf_ready),
      .prs_wf_data      (prs_wf_data),
      .prs_wf_resp      (prs_wf_resp),
      .prs_wf_last      (prs_wf_last),
      .prs_wf_slot      (prs_wf_slot),
      .prs_seq_flush_req(prs_seq_flush_req),
      .prs_seq_flush    (prs_seq_flush),
      .prs_wf_idle      (prs_wf_idle)
  );

  // WEIGHT DECODER
  prs_dec #(
      .BUILD_R(BUILD_R),
      .ADDR_W (ADDR_W),
      .LANES  (LANES)
  ) u_dec (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .prs_seq_job_info    (prs_seq_job_info),
      .prs_seq_tc_dec_valid(prs_seq_tc_dec_valid),
      .prs_dec_tc_ready    (prs_dec_tc_ready),
      .prs_seq_tc_dec      (prs_seq_tc_dec),
      .prs_wf_valid        (prs_wf_valid),
      .prs_dec_wf_ready    (prs_dec_wf_ready),
      .prs_wf_data         (prs_wf_data),
      .prs_wf_resp         (prs_wf_resp),
      .prs_wf_last         (prs_wf_last),
      .prs_wf_slot         (prs_wf_slot),
      .prs_dec_lr_valid    (prs_dec_lr_valid),
      .prs_lut_lr_ready    (prs_lut_lr_ready),
      .prs_dec_lr_data     (prs_dec_lr_data),
      .prs_dec_sc_valid    (prs_dec_sc_valid),
      .prs_dq_sc_ready     (prs_dq_sc_ready),
      .prs_dec_sc_data     (prs_dec_sc_data),
      .prs_dec_of_valid    (prs_dec_of_valid),
      .prs_cor_of_ready    (prs_cor_of_ready),
      .prs_dec_of_data     (prs_dec_of_data),
      .prs_dec_rs_valid    (prs_dec_rs_valid),
      .prs_cor_rs_ready    (prs_cor_rs_ready),
      .prs_dec_rs_data     (prs_dec_rs_data),
      .prs_dec_st_valid    (prs_dec_st_valid),
      .prs_dec_st_slot     (prs_dec_st_slot),
      .prs_dec_st_code     (prs_dec_st_code),
      .prs_dec_st_loc      (prs_dec_st_loc),
      .prs_seq_flush       (prs_seq_flush)
  );

  // ACTIVATION UNIT
  prs_act #(
      .BUILD_R(BUILD_R),
      .ADDR_W (ADDR_W),
      .LANES  (LANES)
  ) u_act (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .prs_seq_job_info    (prs_seq_job_info),
      .prs_seq_act_valid   (prs_seq_act_valid),
      .prs_act_cmd_ready   (prs_act_cmd_ready),
      .prs_seq_act_slot    (prs_seq_act_slot),
      .prs_act_ar_valid    (prs_act_ar_valid),
      .prs_seq_act_ar_ready(prs_seq_act_ar_ready),
      .prs_act_ar_addr     (prs_act_ar_addr),
      .prs_act_ar_len      (prs_act_ar_len),
      .prs_seq_act_r_valid (prs_seq_act_r_valid),
      .prs_seq_act_r_data  (prs_seq_act_r_data),
      .prs_seq_act_r_resp  (prs_seq_act_r_resp),
      .prs_seq_act_r_last  (prs_seq_act_r_last),
      .prs_act_st_valid    (prs_act_st_valid),
      .prs_act_st_slot     (prs_act_st_slot),
      .prs_act_st_code     (prs_act_st_code),
      .prs_act_st_loc      (prs_act_st_loc),
      .prs_act_base        (prs_act_base),
      .prs_act_tokens      (prs_act_tokens),
      .prs_act_absmax      (prs_act_absmax),
      .prs_act_tsum        (prs_act_tsum),
      .prs_tbl_sp_rd_valid (prs_tbl_sp_rd_valid),
      .prs_tbl_sp_rd_addr  (prs_tbl_sp_rd_addr),
      .prs_act_sp_rd_data  (prs_act_sp_rd_data),
      .prs_tbl_free_valid  (prs_tbl_free_valid),
      .prs_tbl_free_bytes  (prs_tbl_free_bytes),
      .prs_seq_flush_req   (prs_seq_flush_req),
      .prs_seq_flush       (prs_seq_flush),
      .prs_act_idle        (prs_act_idle)
  );

  // TABLE BUILDER
  prs_tbl #(
      .BUILD_R(BUILD_R),
      .LANES  (LANES)
  ) u_tbl (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .prs_seq_job_info    (prs_seq_job_info),
      .prs_seq_tc_tbl_valid(prs_seq_tc_tbl_valid),
      .prs_tbl_tc_ready    (prs_tbl_tc_ready),
      .prs_seq_tc_tbl      (prs_seq_tc_tbl),
      .prs_act_base        (prs_act_base),
      .prs_act_tokens      (prs_act_tokens),
      .prs_tbl_sp_rd_valid (prs_tbl_sp_rd_valid),
      .prs_tbl_sp_rd_addr  (prs_tbl_sp_rd_addr),
      .prs_act_sp_rd_data  (prs_act_sp_rd_data),
      .prs_tbl_free_valid  (prs_tbl_free_valid),
      .prs_tbl_free_bytes  (prs_tbl_free_bytes),
      .prs_tbl_tw_valid    (prs_tbl_tw_valid),
      .prs_tbl_tw_lane     (prs_tbl_tw_lane),
      .prs_tbl_tw_rep      (prs_tbl_tw_rep),
      .prs_tbl_tw_data     (prs_tbl_tw_data),
      .prs_tbl_tdone       (prs_tbl_tdone),
      .prs_lut_trel        (prs_lut_trel),
      .prs_tbl_qs_valid    (prs_tbl_qs_valid),
      .prs_tbl_qs_chunk    (prs_tbl_qs_chunk),
      .prs_tbl_qs_data     (prs_tbl_qs_data),
      .prs_tbl_qs_last     (prs_tbl_qs_last),
      .prs_seq_flush       (prs_seq_flush)
  );

  // LOOKUP-ACCUMULATE ARRAY
  prs_lut #(
      .BUILD_R(BUILD_R),
      .LANES  (LANES)
  ) u_lut (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .prs_seq_tc_lut_valid(prs_seq_tc_lut_valid),
      .prs_lut_tc_ready    (prs_lut_tc_ready),
      .prs_seq_tc_lut      (prs_seq_tc_lut),
      .prs_dec_lr_valid    (prs_dec_lr_valid),
      .prs_lut_lr_ready    (prs_lut_lr_ready),
      .prs_dec_lr_data     (prs_dec_lr_data),
      .prs_tbl_tw_valid    (prs_tbl_tw_valid),
      .prs_tbl_tw_lane     (prs_tbl_tw_lane),
      .prs_tbl_tw_rep      (prs_tbl_tw_rep),
      .prs_tbl_tw_data     (prs_tbl_tw_data),
      .prs_tbl_tdone       (prs_tbl_tdone),
      .prs_lut_trel        (prs_lut_trel),
      .prs_lut_sp_valid    (prs_lut_sp_valid),
      .prs_lut_sp_mask     (prs_lut_sp_mask),
      .prs_lut_sp_value    (prs_lut_sp_value),
      .prs_lut_sp_row      (prs_lut_sp_row),
      .prs_lut_sp_token    (prs_lut_sp_token),
      .prs_lut_sp_end      (prs_lut_sp_end),
      .prs_dq_credit       (prs_dq_credit),
      .prs_cor_cv_valid    (prs_cor_cv_valid),
      .prs_lut_cv_ready    (prs_lut_cv_ready),
      .prs_cor_cv_data     (prs_cor_cv_data),
      .prs_seq_flush       (prs_seq_flush)
  );

  // DEQUANTIZE AND WRITE-BACK
  prs_dq #(
      .BUILD_R(BUILD_R),
      .ADDR_W (ADDR_W),
      .LANES  (LANES)
  ) u_dq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .prs_seq_job_info   (prs_seq_job_info),
      .prs_seq_tc_dq_valid(prs_seq_tc_dq_valid),
      .prs_dq_tc_ready    (prs_dq_tc_ready),
      .prs_seq_tc_dq      (prs_seq_tc_dq),
      .prs_act_absmax     (prs_act_absmax),
      .prs_dec_sc_valid   (prs_dec_sc_valid),
      .prs_dq_sc_ready    (prs_dq_sc_ready),
      .prs_dec_sc_data    (prs_dec_sc_data),
      .prs_lut_sp_valid   (prs_lut_sp_valid),
      .prs_lut_sp_mask    (prs_lut_sp_mask),
      .prs_lut_sp_value   (prs_lut_sp_value),
      .prs_lut_sp_row     (prs_lut_sp_row),
      .prs_lut_sp_token   (prs_lut_sp_token),
      .prs_lut_sp_end     (prs_lut_sp_end),
      .prs_dq_credit      (prs_dq_credit),
      .prs_seq_commit     (prs_seq_commit),
      .prs_dq_aw_valid    (prs_dq_aw_valid),
      .prs_seq_dq_aw_ready(prs_seq_dq_aw_ready),
      .prs_dq_aw_addr     (prs_dq_aw_addr),
      .prs_dq_aw_len      (prs_dq_aw_len),
      .prs_dq_w_valid     (prs_dq_w_valid),
      .prs_seq_dq_w_ready (prs_seq_dq_w_ready),
      .prs_dq_w_data      (prs_dq_w_data),
      .prs_dq_w_strb      (prs_dq_w_strb),
      .prs_dq_w_last      (prs_dq_w_last),
      .prs_seq_dq_b_valid (prs_seq_dq_b_valid),
      .prs_seq_dq_b_resp  (prs_seq_dq_b_resp),
      .prs_dq_st_valid    (prs_dq_st_valid),
      .prs_dq_st_slot     (prs_dq_st_slot),
      .prs_dq_st_code     (prs_dq_st_code),
      .prs_dq_st_loc      (prs_dq_st_loc),
      .prs_seq_flush_req  (prs_seq_flush_req),
      .prs_seq_flush      (prs_seq_flush),
      .prs_dq_idle        (prs_dq_idle)
  );

  // CORRECTION
  // Build D has no correction unit, and its descriptors never carry
  // offsets or residuals, so the decoder's metadata outputs stay idle and
  // the array takes no correction entries.
  generate
    if (BUILD_R != 0) begin : g_cor
      prs_cor #(
          .LANES(LANES)
      ) u_cor (
          .clk                 (clk),
          .rst_n               (rst_sync_n),
          .prs_seq_job_info    (prs_seq_job_info),
          .prs_seq_tc_cor_valid(prs_seq_tc_cor_valid),
          .prs_cor_tc_ready    (prs_cor_tc_ready),
          .prs_seq_tc_cor      (prs_seq_tc_cor),
          .prs_dec_of_valid    (prs_dec_of_valid),
          .prs_cor_of_ready    (prs_cor_of_ready),
          .prs_dec_of_data     (prs_dec_of_data),
          .prs_dec_rs_valid    (prs_dec_rs_valid),
          .prs_cor_rs_ready    (prs_cor_rs_ready),
          .prs_dec_rs_data     (prs_dec_rs_data),
          .prs_act_tsum        (prs_act_tsum),
          .prs_tbl_qs_valid    (prs_tbl_qs_valid),
          .prs_tbl_qs_chunk    (prs_tbl_qs_chunk),
          .prs_tbl_qs_data     (prs_tbl_qs_data),
          .prs_tbl_qs_last     (prs_tbl_qs_last),
          .prs_cor_cv_valid    (prs_cor_cv_valid),
          .prs_lut_cv_ready    (prs_lut_cv_ready),
          .prs_cor_cv_data     (prs_cor_cv_data),
          .prs_seq_flush       (prs_seq_flush)
      );
    end else begin : g_no_cor
      assign prs_cor_tc_ready = 1'b1;
      assign prs_cor_of_ready = 1'b1;
      assign prs_cor_rs_ready = 1'b1;
      assign prs_cor_cv_valid = 1'b0;
      assign prs_cor_cv_data  = {(3 * ACC_W) {1'b0}};
    end
  endgenerate

endmodule
