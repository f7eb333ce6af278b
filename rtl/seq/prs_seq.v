// Registers and sequencer unit.
module prs_seq #(
    parameter integer BUILD_R = 0,
    parameter integer LANES   = 96,
    parameter integer ADDR_W  = 40
) (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    m_axi_d_awid,
    m_axi_d_awaddr,
    m_axi_d_awlen,
    m_axi_d_awsize,
    m_axi_d_awburst,
    m_axi_d_awvalid,
    m_axi_d_awready,
    m_axi_d_wdata,
    m_axi_d_wstrb,
    m_axi_d_wlast,
    m_axi_d_wvalid,
    m_axi_d_wready,
    m_axi_d_bid,
    m_axi_d_bresp,
    m_axi_d_bvalid,
    m_axi_d_bready,
    m_axi_d_arid,
    m_axi_d_araddr,
    m_axi_d_arlen,
    m_axi_d_arsize,
    m_axi_d_arburst,
    m_axi_d_arvalid,
    m_axi_d_arready,
    m_axi_d_rid,
    m_axi_d_rdata,
    m_axi_d_rresp,
    m_axi_d_rlast,
    m_axi_d_rvalid,
    m_axi_d_rready,
    irq,
    prs_seq_job_info,
    prs_seq_wf_valid,
    prs_wf_cmd_ready,
    prs_seq_wf_slot,
    prs_seq_act_valid,
    prs_act_cmd_ready,
    prs_seq_act_slot,
    prs_seq_tc_dec_valid,
    prs_dec_tc_ready,
    prs_seq_tc_dec,
    prs_seq_tc_tbl_valid,
    prs_tbl_tc_ready,
    prs_seq_tc_tbl,
    prs_seq_tc_lut_valid,
    prs_lut_tc_ready,
    prs_seq_tc_lut,
    prs_seq_tc_dq_valid,
    prs_dq_tc_ready,
    prs_seq_tc_dq,
    prs_seq_tc_cor_valid,
    prs_cor_tc_ready,
    prs_seq_tc_cor,
    prs_seq_commit,
    prs_seq_flush_req,
    prs_seq_flush,
    prs_act_st_valid,
    prs_act_st_slot,
    prs_act_st_code,
    prs_act_st_loc,
    prs_dec_st_valid,
    prs_dec_st_slot,
    prs_dec_st_code,
    prs_dec_st_loc,
    prs_dq_st_valid,
    prs_dq_st_slot,
    prs_dq_st_code,
    prs_dq_st_loc,
    prs_wf_idle,
    prs_act_idle,
    prs_dq_idle,
    prs_act_ar_valid,
    prs_act_ar_addr,
    prs_act_ar_len,
    prs_seq_act_ar_ready,
    prs_seq_act_r_valid,
    prs_seq_act_r_data,
    prs_seq_act_r_resp,
    prs_seq_act_r_last,
    prs_dq_aw_valid,
    prs_dq_aw_addr,
    prs_dq_aw_len,
    prs_dq_w_valid,
    prs_dq_w_data,
    prs_dq_w_strb,
    prs_dq_w_last,
    prs_seq_dq_aw_ready,
    prs_seq_dq_w_ready,
    prs_seq_dq_b_valid,
    prs_seq_dq_b_resp
);

  // The shared tables are included whole, so most entries go unused here.
  // verilator lint_off UNUSEDPARAM
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  // verilator lint_on UNUSEDPARAM

  // CLOCK AND RESET
  input wire clk;
  input wire rst_n;

  // REGISTERS
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // DATA PORT
  output wire [0:0] m_axi_d_awid;
  output wire [ADDR_W-1:0] m_axi_d_awaddr;
  output wire [7:0] m_axi_d_awlen;
  output wire [2:0] m_axi_d_awsize;
  output wire [1:0] m_axi_d_awburst;
  output wire m_axi_d_awvalid;
  input wire m_axi_d_awready;
  output wire [511:0] m_axi_d_wdata;
  output wire [63:0] m_axi_d_wstrb;
  output wire m_axi_d_wlast;
  output wire m_axi_d_wvalid;
  input wire m_axi_d_wready;
  input wire [0:0] m_axi_d_bid;
  input wire [1:0] m_axi_d_bresp;
  input wire m_axi_d_bvalid;
  output wire m_axi_d_bready;
  output wire [0:0] m_axi_d_arid;
  output wire [ADDR_W-1:0] m_axi_d_araddr;
  output wire [7:0] m_axi_d_arlen;
  output wire [2:0] m_axi_d_arsize;
  output wire [1:0] m_axi_d_arburst;
  output wire m_axi_d_arvalid;
  input wire m_axi_d_arready;
  input wire [0:0] m_axi_d_rid;
  input wire [511:0] m_axi_d_rdata;
  input wire [1:0] m_axi_d_rresp;
  input wire m_axi_d_rlast;
  input wire m_axi_d_rvalid;
  output wire m_axi_d_rready;
  output wire irq;

  // JOB COMMANDS
  output wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  output wire prs_seq_wf_valid;
  input wire prs_wf_cmd_ready;
  output wire prs_seq_wf_slot;
  output wire prs_seq_act_valid;
  input wire prs_act_cmd_ready;
  output wire prs_seq_act_slot;

  // TILE COMMANDS
  output wire prs_seq_tc_dec_valid;
  input wire prs_dec_tc_ready;
  output wire [PRS_TC_W-1:0] prs_seq_tc_dec;
  output wire prs_seq_tc_tbl_valid;
  input wire prs_tbl_tc_ready;
  output wire [PRS_TC_W-1:0] prs_seq_tc_tbl;
  output wire prs_seq_tc_lut_valid;
  input wire prs_lut_tc_ready;
  output wire [PRS_TC_W-1:0] prs_seq_tc_lut;
  output wire prs_seq_tc_dq_valid;
  input wire prs_dq_tc_ready;
  output wire [PRS_TC_W-1:0] prs_seq_tc_dq;
  output wire prs_seq_tc_cor_valid;
  input wire prs_cor_tc_ready;
  output wire [PRS_TC_W-1:0] prs_seq_tc_cor;

  // COMMIT AND FLUSH
  output wire prs_seq_commit;
  output wire prs_seq_flush_req;
  output wire prs_seq_flush;

  // UNIT STATUS
  input wire prs_act_st_valid;
  input wire prs_act_st_slot;
  input wire [7:0] prs_act_st_code;
  input wire [ADDR_W-1:0] prs_act_st_loc;
  input wire prs_dec_st_valid;
  input wire prs_dec_st_slot;
  input wire [7:0] prs_dec_st_code;
  input wire [ADDR_W-1:0] prs_dec_st_loc;
  input wire prs_dq_st_valid;
  input wire prs_dq_st_slot;
  input wire [7:0] prs_dq_st_code;
  input wire [ADDR_W-1:0] prs_dq_st_loc;
  input wire prs_wf_idle;
  input wire prs_act_idle;
  input wire prs_dq_idle;

  // DATA PORT CLIENTS
  input wire prs_act_ar_valid;
  input wire [ADDR_W-1:0] prs_act_ar_addr;
  input wire [7:0] prs_act_ar_len;
  output wire prs_seq_act_ar_ready;
  output wire prs_seq_act_r_valid;
  output wire [511:0] prs_seq_act_r_data;
  output wire [1:0] prs_seq_act_r_resp;
  output wire prs_seq_act_r_last;
  input wire prs_dq_aw_valid;
  input wire [ADDR_W-1:0] prs_dq_aw_addr;
  input wire [7:0] prs_dq_aw_len;
  input wire prs_dq_w_valid;
  input wire [511:0] prs_dq_w_data;
  input wire [63:0] prs_dq_w_strb;
  input wire prs_dq_w_last;
  output wire prs_seq_dq_aw_ready;
  output wire prs_seq_dq_w_ready;
  output wire prs_seq_dq_b_valid;
  output wire [1:0] prs_seq_dq_b_resp;

  // REGISTERS
  wire              prs_reg_enable;
  wire [ADDR_W-1:0] prs_reg_ring_base;
  wire [      15:0] prs_reg_ring_head;
  wire [      15:0] prs_reg_ring_tail;
  wire              prs_reg_halted;
  wire              prs_seq_tail_step;
  wire              prs_seq_done_step;
  wire              prs_seq_irq_done;
  wire              prs_seq_err_set;
  wire [       7:0] prs_seq_err_code;
  wire [ADDR_W-1:0] prs_seq_err_loc;
  wire [      15:0] prs_seq_err_job;

  prs_reg #(
      .BUILD_R(BUILD_R),
      .LANES  (LANES),
      .ADDR_W (ADDR_W)
  ) u_reg (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .prs_reg_enable   (prs_reg_enable),
      .prs_reg_ring_base(prs_reg_ring_base),
      .prs_reg_ring_head(prs_reg_ring_head),
      .prs_reg_ring_tail(prs_reg_ring_tail),
      .prs_reg_halted   (prs_reg_halted),
      .prs_seq_tail_step(prs_seq_tail_step),
      .prs_seq_done_step(prs_seq_done_step),
      .prs_seq_irq_done (prs_seq_irq_done),
      .prs_seq_err_set  (prs_seq_err_set),
      .prs_seq_err_code (prs_seq_err_code),
      .prs_seq_err_loc  (prs_seq_err_loc),
      .prs_seq_err_job  (prs_seq_err_job),
      .irq              (irq)
  );

  // SLOT STATE
  wire [         1:0] slot_busy;
  wire [         1:0] slot_runnable;
  wire [         1:0] slot_wf_done;
  wire [         1:0] slot_act_done;
  wire [         1:0] slot_tile_done;
  wire [         1:0] slot_can_commit;
  wire [         1:0] slot_all_committed;
  wire [         1:0] slot_finished;
  wire [         1:0] slot_err_valid;
  wire [         1:0] slot_err_final;
  wire [        15:0] slot_err_code;
  wire [2*ADDR_W-1:0] slot_err_loc;
  wire [         1:0] slot_alloc;
  wire [         1:0] slot_load;
  wire [         1:0] slot_release;
  wire [         1:0] slot_wf_sent;
  wire [         1:0] slot_act_sent;
  wire [         1:0] slot_tiled;
  wire [         1:0] slot_commit;
  wire [         1:0] slot_commit_leave;

  // FETCH AND CHECK
  wire                seq_flush = prs_seq_flush;
  wire                alloc_slot;
  wire                err_active;
  wire                fetch_alloc;
  wire                fetch_idle;
  wire                fetch_ar_valid;
  wire                fetch_ar_ready;
  wire [  ADDR_W-1:0] fetch_ar_addr;
  wire                fetch_r_valid;
  wire [       511:0] fetch_r_data;
  wire [         1:0] fetch_r_resp;
  wire [        15:0] fetch_index;
  wire                fetch_desc_valid;
  wire                check_valid;
  wire [PRS_JI_W-1:0] desc_info;
  wire [         7:0] check_code;
  wire [  ADDR_W-1:0] check_loc;

  prs_seq_fetch #(
      .ADDR_W(ADDR_W)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (prs_reg_enable),
      .halted     (prs_reg_halted),
      .hold       (err_active || |(slot_busy & slot_err_valid)),
      .ring_base  (prs_reg_ring_base),
      .ring_head  (prs_reg_ring_head),
      .ring_tail  (prs_reg_ring_tail),
      .slot_free  (!slot_busy[alloc_slot]),
      .tail_step  (prs_seq_tail_step),
      .alloc      (fetch_alloc),
      .ar_valid   (fetch_ar_valid),
      .ar_ready   (fetch_ar_ready),
      .ar_addr    (fetch_ar_addr),
      .r_valid    (fetch_r_valid),
      .index      (fetch_index),
      .desc_valid (fetch_desc_valid),
      .check_valid(check_valid),
      .idle       (fetch_idle)
  );

  prs_seq_check #(
      .BUILD_R(BUILD_R),
      .ADDR_W (ADDR_W),
      .JI_W   (PRS_JI_W)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (seq_flush),
      .desc_valid(fetch_desc_valid),
      .desc_data (fetch_r_data),
      .desc_resp (fetch_r_resp),
      .desc_addr (fetch_ar_addr),
      .desc_index(fetch_index),
      .desc_info (desc_info),
      .out_valid (check_valid),
      .out_code  (check_code),
      .out_loc   (check_loc)
  );

  assign slot_alloc = {fetch_alloc && alloc_slot, fetch_alloc && !alloc_slot};
  assign slot_load  = {check_valid && alloc_slot, check_valid && !alloc_slot};

  // JOB SLOTS
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      prs_seq_job #(
          .ADDR_W(ADDR_W),
          .JI_W  (PRS_JI_W)
      ) u_job (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (seq_flush),
          .alloc        (slot_alloc[slot]),
          .capture      (fetch_desc_valid && (alloc_slot == slot)),
          .capture_info (desc_info),
          .load         (slot_load[slot]),
          .load_code    (check_code),
          .load_loc     (check_loc),
          .release_slot (slot_release[slot]),
          .wf_sent      (slot_wf_sent[slot]),
          .act_sent     (slot_act_sent[slot]),
          .tiled        (slot_tiled[slot]),
          .commit       (slot_commit[slot]),
          .commit_leave (slot_commit_leave[slot]),
          .act_st_valid (prs_act_st_valid && (prs_act_st_slot == slot)),
          .act_st_code  (prs_act_st_code),
          .act_st_loc   (prs_act_st_loc),
          .dec_st_valid (prs_dec_st_valid && (prs_dec_st_slot == slot)),
          .dec_st_code  (prs_dec_st_code),
          .dec_st_loc   (prs_dec_st_loc),
          .dq_st_valid  (prs_dq_st_valid && (prs_dq_st_slot == slot)),
          .dq_st_code   (prs_dq_st_code),
          .dq_st_loc    (prs_dq_st_loc),
          .busy         (slot_busy[slot]),
          .info         (prs_seq_job_info[slot*PRS_JI_W+:PRS_JI_W]),
          .wf_done      (slot_wf_done[slot]),
          .act_done     (slot_act_done[slot]),
          .tile_done    (slot_tile_done[slot]),
          .err_valid    (slot_err_valid[slot]),
          .err_code     (slot_err_code[slot*8+:8]),
          .err_loc      (slot_err_loc[slot*ADDR_W+:ADDR_W]),
          .runnable     (slot_runnable[slot]),
          .can_commit   (slot_can_commit[slot]),
          .all_committed(slot_all_committed[slot]),
          .finished     (slot_finished[slot]),
          .err_final    (slot_err_final[slot])
      );
    end
  endgenerate

  // SLOT FIELDS
  localparam integer INFO1 = PRS_JI_W;

  wire [1:0] slot_fence = {
    prs_seq_job_info[INFO1+PRS_JI_FLAGS+PRS_FLAG_FENCE],
    prs_seq_job_info[PRS_JI_FLAGS+PRS_FLAG_FENCE]
  };
  wire [1:0] slot_irq = {
    prs_seq_job_info[INFO1+PRS_JI_FLAGS+PRS_FLAG_IRQ], prs_seq_job_info[PRS_JI_FLAGS+PRS_FLAG_IRQ]
  };
  wire [31:0] slot_index = {
    prs_seq_job_info[INFO1+PRS_JI_INDEX+:16], prs_seq_job_info[PRS_JI_INDEX+:16]
  };
  wire [63:0] slot_tag = {prs_seq_job_info[INFO1+PRS_JI_TAG+:32], prs_seq_job_info[PRS_JI_TAG+:32]};

  // COMMANDS
  wire oldest;
  wire tiler_idle;
  wire tiler_last;
  wire tile_start;
  wire tile_slot;

  prs_seq_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (seq_flush),
      .hold             (prs_seq_flush_req),
      .load             (check_valid),
      .runnable         (slot_runnable),
      .fence            (slot_fence),
      .wf_done          (slot_wf_done),
      .act_done         (slot_act_done),
      .tile_done        (slot_tile_done),
      .oldest           (oldest),
      .alloc_slot       (alloc_slot),
      .wf_sent          (slot_wf_sent),
      .act_sent         (slot_act_sent),
      .tiled            (slot_tiled),
      .prs_seq_wf_valid (prs_seq_wf_valid),
      .prs_wf_cmd_ready (prs_wf_cmd_ready),
      .prs_seq_wf_slot  (prs_seq_wf_slot),
      .prs_seq_act_valid(prs_seq_act_valid),
      .prs_act_cmd_ready(prs_act_cmd_ready),
      .prs_seq_act_slot (prs_seq_act_slot),
      .tiler_idle       (tiler_idle),
      .tiler_last       (tiler_last),
      .tile_start       (tile_start),
      .tile_slot        (tile_slot)
  );

  // TILES
  wire [16:0] tile_rows = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_N+:17] : prs_seq_job_info[PRS_JI_N+:17];
  wire [15:0] tile_cols = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_K+:16] : prs_seq_job_info[PRS_JI_K+:16];
  wire [1:0] tile_pack = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_PACK+:2] : prs_seq_job_info[PRS_JI_PACK+:2];
  wire [1:0] tile_smode = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_SMODE+:2] : prs_seq_job_info[PRS_JI_SMODE+:2];
  wire [3:0] tile_flags = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_FLAGS+:4] : prs_seq_job_info[PRS_JI_FLAGS+:4];
  wire [3:0] tile_batch = tile_slot ? prs_seq_job_info[INFO1+PRS_JI_BATCH+:4] : prs_seq_job_info[PRS_JI_BATCH+:4];

  prs_seq_tiler #(
      .BUILD_R(BUILD_R),
      .TC_W   (PRS_TC_W)
  ) u_tiler (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (seq_flush),
      .start               (tile_start),
      .start_slot          (tile_slot),
      .job_rows            (tile_rows),
      .job_cols            (tile_cols),
      .job_pack            (tile_pack),
      .job_smode           (tile_smode),
      .job_flags           (tile_flags),
      .job_batch           (tile_batch),
      .idle                (tiler_idle),
      .last_issued         (tiler_last),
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
      .prs_seq_tc_cor      (prs_seq_tc_cor)
  );

  // COMMITS, RECORDS AND ERRORS
  wire              rec_aw_valid;
  wire              rec_aw_ready;
  wire [ADDR_W-1:0] rec_aw_addr;
  wire              rec_w_valid;
  wire              rec_w_ready;
  wire [     511:0] rec_w_data;
  wire              rec_b_valid;
  wire [       1:0] rec_b_resp;

  prs_seq_done #(
      .ADDR_W(ADDR_W)
  ) u_done (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (prs_reg_ring_base),
      .busy             (slot_busy),
      .can_commit       (slot_can_commit),
      .all_committed    (slot_all_committed),
      .finished         (slot_finished),
      .err_final        (slot_err_final),
      .err_code         (slot_err_code),
      .err_loc          (slot_err_loc),
      .job_index        (slot_index),
      .job_tag          (slot_tag),
      .job_irq          (slot_irq),
      .oldest           (oldest),
      .commit_slot      (slot_commit),
      .commit_leave     (slot_commit_leave),
      .release_slot     (slot_release),
      .err_active       (err_active),
      .prs_dq_st_valid  (prs_dq_st_valid),
      .prs_wf_idle      (prs_wf_idle),
      .prs_act_idle     (prs_act_idle),
      .prs_dq_idle      (prs_dq_idle),
      .fetch_idle       (fetch_idle),
      .prs_seq_commit   (prs_seq_commit),
      .prs_seq_flush_req(prs_seq_flush_req),
      .prs_seq_flush    (prs_seq_flush),
      .rec_aw_valid     (rec_aw_valid),
      .rec_aw_ready     (rec_aw_ready),
      .rec_aw_addr      (rec_aw_addr),
      .rec_w_valid      (rec_w_valid),
      .rec_w_ready      (rec_w_ready),
      .rec_w_data       (rec_w_data),
      .rec_b_valid      (rec_b_valid),
      .rec_b_resp       (rec_b_resp),
      .done_step        (prs_seq_done_step),
      .irq_done         (prs_seq_irq_done),
      .err_set          (prs_seq_err_set),
      .err_set_code     (prs_seq_err_code),
      .err_set_loc      (prs_seq_err_loc),
      .err_set_job      (prs_seq_err_job)
  );

  // DATA PORT
  prs_seq_dport #(
      .ADDR_W(ADDR_W)
  ) u_dport (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_ar_valid      (fetch_ar_valid),
      .fetch_ar_ready      (fetch_ar_ready),
      .fetch_ar_addr       (fetch_ar_addr),
      .fetch_r_valid       (fetch_r_valid),
      .fetch_r_data        (fetch_r_data),
      .fetch_r_resp        (fetch_r_resp),
      .rec_aw_valid        (rec_aw_valid),
      .rec_aw_ready        (rec_aw_ready),
      .rec_aw_addr         (rec_aw_addr),
      .rec_w_valid         (rec_w_valid),
      .rec_w_ready         (rec_w_ready),
      .rec_w_data          (rec_w_data),
      .rec_b_valid         (rec_b_valid),
      .rec_b_resp          (rec_b_resp),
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
      .prs_seq_dq_b_resp   (prs_seq_dq_b_resp),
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
      .m_axi_d_rready      (m_axi_d_rready)
  );

endmodule
