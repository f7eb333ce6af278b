// Weight decoder: metadata split and checks, weight decode and checks, lane-row gearbox.
module prs_dec #(
    parameter integer BUILD_R = 0,
    parameter integer ADDR_W  = 40,
    parameter integer LANES   = 96
) (
    clk,
    rst_n,
    prs_seq_job_info,
    prs_seq_tc_dec_valid,
    prs_dec_tc_ready,
    prs_seq_tc_dec,
    prs_wf_valid,
    prs_dec_wf_ready,
    prs_wf_data,
    prs_wf_resp,
    prs_wf_last,
    prs_wf_slot,
    prs_dec_lr_valid,
    prs_lut_lr_ready,
    prs_dec_lr_data,
    prs_dec_sc_valid,
    prs_dq_sc_ready,
    prs_dec_sc_data,
    prs_dec_of_valid,
    prs_cor_of_ready,
    prs_dec_of_data,
    prs_dec_rs_valid,
    prs_cor_rs_ready,
    prs_dec_rs_data,
    prs_dec_st_valid,
    prs_dec_st_slot,
    prs_dec_st_code,
    prs_dec_st_loc,
    prs_seq_flush
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  `include "prs_cmd.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [2*PRS_JI_W-1:0] prs_seq_job_info;
  input wire prs_seq_tc_dec_valid;
  output wire prs_dec_tc_ready;
  input wire [PRS_TC_W-1:0] prs_seq_tc_dec;
  input wire prs_wf_valid;
  output wire prs_dec_wf_ready;
  input wire [PRS_BEAT_W-1:0] prs_wf_data;
  input wire [1:0] prs_wf_resp;
  input wire prs_wf_slot;
  input wire prs_wf_last;
  output wire prs_dec_lr_valid;
  input wire prs_lut_lr_ready;
  output wire [PRS_LROW_W-1:0] prs_dec_lr_data;
  output wire prs_dec_sc_valid;
  input wire prs_dq_sc_ready;
  output wire [PRS_BEAT_W-1:0] prs_dec_sc_data;
  output wire prs_dec_of_valid;
  output wire [PRS_BEAT_W-1:0] prs_dec_of_data;
  output wire prs_dec_rs_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire prs_cor_of_ready;  // unused in build D
  input wire prs_cor_rs_ready;  // unused in build D
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [PRS_BEAT_W-1:0] prs_dec_rs_data;
  output reg prs_dec_st_valid;
  output reg prs_dec_st_slot;
  output reg [7:0] prs_dec_st_code;
  output reg [ADDR_W-1:0] prs_dec_st_loc;
  input wire prs_seq_flush;

  localparam [1:0] PART_SCALE = 2'd0;
  localparam [1:0] PART_OFFSET = 2'd1;
  localparam [1:0] PART_RESID = 2'd2;
  localparam [1:0] PART_WEIGHT = 2'd3;

  localparam integer SUBS = PRS_SLICE_GROUPS / LANES;  // sub-beats per weight beat
  localparam integer SUB_W = PRS_BEAT_W / SUBS;
  localparam [1:0] LAST_SUB = SUBS[1:0] - 2'd1;
  localparam integer META_DEPTH = (SUBS == 1) ? 2 : 1;
  localparam integer IN_DEPTH = 2;  // input beat buffer entries
  localparam integer SUB_GROUPS_2BIT = PRS_GPB_2BIT / SUBS;  // groups per sub-beat
  localparam integer SUB_GROUPS_5T = PRS_GPB_5T / SUBS;
  localparam integer SUB_GROUPS_3OF4 = PRS_GPB_3OF4 / SUBS;
  localparam integer SCALES_PER_BEAT = 32;
  localparam integer RES_ROWS_PER_BEAT = 7;
  localparam integer LEN_W = 32;
  localparam [ADDR_W-1:0] BEAT_STRIDE = {{(ADDR_W - 32) {1'b0}}, PRS_BEAT_BYTES};
  localparam [9:0] SCALE_STEP = 10'd32;
  localparam [8:0] RES_ROW_STEP = 9'd7;
  localparam [14:0] GROUP_CAP = 15'd96;

  // JOB RECORDS
  wire [PRS_JI_W-1:0] job_info[0:1];

  assign job_info[0] = prs_seq_job_info[PRS_JI_W-1:0];
  assign job_info[1] = prs_seq_job_info[2*PRS_JI_W-1:PRS_JI_W];

  // CONTROL STATE
  reg stopped;  // error reported, wait for flush
  reg draining;  // stream past its layout, drop beats until last
  reg short_pend;  // stream ended before its layout, report at the next beat due

  // TILE COMMAND PREFETCH
  wire [8:0] tc_rows = prs_seq_tc_dec[PRS_TC_ROWS+:9];
  wire [8:0] tc_kw = prs_seq_tc_dec[PRS_TC_KW+:9];
  wire [6:0] tc_groups = prs_seq_tc_dec[PRS_TC_GROUPS+:7];
  wire [1:0] tc_smode = prs_seq_tc_dec[PRS_TC_SMODE+:2];
  wire [9:0] tc_rows_x2 = {tc_rows, 1'b0};
  wire [9:0] tc_group_scales = (tc_kw > 9'd256) ? {1'b0, tc_rows} + tc_rows_x2 :
                               (tc_kw > 9'd128) ? tc_rows_x2 : {1'b0, tc_rows};
  wire [9:0] tc_scales = (tc_smode == PRS_SCALE_TENSOR) ? 10'd1 :
                         (tc_smode == PRS_SCALE_ROW) ? {1'b0, tc_rows} : tc_group_scales;
  wire [14:0] tc_part_groups = {6'd0, tc_rows} * {8'd0, tc_groups};

  reg nxt_valid;
  reg [PRS_TC_W-1:0] nxt_tc;
  reg [9:0] nxt_scales;
  reg [14:0] nxt_groups;

  // Readies stay low until the first cycle after reset.
  reg alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign prs_dec_tc_ready = alive && !nxt_valid && !stopped;

  wire tc_take = prs_seq_tc_dec_valid && prs_dec_tc_ready;

  // CURRENT TILE
  reg cur_valid;
  reg cur_slot;
  reg cur_job_head;  // next beat is the first of its job
  reg cur_job_last;
  reg cur_weight_first;
  reg [4:0] cur_ms_left;
  reg [3:0] cur_mo_left;
  reg [5:0] cur_mr_left;
  reg [8:0] cur_wt_left;
  reg [9:0] cur_scales_left;
  reg [8:0] cur_res_rows_left;
  reg [14:0] cur_groups_left;
  reg [1:0] cur_pack;
  reg [6:0] cur_group_count;
  reg cur_packed;
  reg [8:0] cur_rows;
  reg [ADDR_W-1:0] next_addr;
  reg [1:0] sub;  // sub-beat of the weight beat on the input

  // INPUT BUFFER
  // Two beats are held ahead of the checks, so the ready to the fetch comes
  // from registers and the decode starts from a flop.
  wire head_valid;
  wire [PRS_BEAT_W-1:0] head_data;
  wire head_last;
  wire head_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] head_resp;  // bit 1 flags SLVERR and DECERR
  wire head_slot;  // checked against the tile in the checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] in_count;

  // Beats are taken only while a tile is current, so the first beats of a job
  // wait at the fetch for its tile command.
  wire wf_open = alive && (draining || (cur_valid && !stopped && !short_pend));
  wire in_buf_ready = (in_count != IN_DEPTH[1:0]);
  wire in_push = prs_wf_valid && wf_open && in_buf_ready;

  assign prs_dec_wf_ready = wf_open && in_buf_ready;

  prs_gated_fifo #(
      .WIDTH  (PRS_BEAT_W + 4),
      .DEPTH  (IN_DEPTH),
      .COUNT_W(2),
      .PRELOAD(1)
  ) u_in_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .push     (in_push),
      .push_data({prs_wf_slot, prs_wf_last, prs_wf_resp, prs_wf_data}),
      .pop      (head_pop),
      .valid    (head_valid),
      .count    (in_count),
      .head     ({head_slot, head_last, head_resp, head_data})
  );

  // BEAT INPUT
  // A beat is checked whole in the cycle its first sub-beat goes on, and with
  // LANES below 96 its weight sub-beats then go on one per cycle while the
  // fetch holds the beat.
  wire [1:0] part = (cur_ms_left != 5'd0) ? PART_SCALE :
                    (cur_mo_left != 4'd0) ? PART_OFFSET :
                    (cur_mr_left != 6'd0) ? PART_RESID : PART_WEIGHT;
  wire tile_end = (part == PART_WEIGHT) && (cur_wt_left == 9'd1);
  wire layout_end = tile_end && cur_job_last;
  wire [1:0] sub_index = (SUBS == 1) ? 2'd0 : sub;
  wire first_sub = (sub_index == 2'd0);

  // The sub-beat size and the end of the part come from registers, so the
  // gearbox room test sees the sub-beat count early.
  reg [7:0] cur_sub_groups;  // groups of a full weight sub-beat
  reg cur_sub_end;  // the groups left fit in one sub-beat

  wire [1:0] nxt_pack = nxt_tc[PRS_TC_PACK+:2];
  wire [7:0] nxt_sub_groups = (nxt_pack == PRS_PACK_2BIT) ? SUB_GROUPS_2BIT[7:0] :
                              (nxt_pack == PRS_PACK_5T) ? SUB_GROUPS_5T[7:0] :
                              SUB_GROUPS_3OF4[7:0];
  wire [14:0] nxt_sub_groups_wide = {7'd0, nxt_sub_groups};

  wire [14:0] sub_groups_wide = {7'd0, cur_sub_groups};
  wire sub_end = cur_sub_end;
  wire [8:0] sub_count = sub_end ? {1'b0, cur_groups_left[7:0]} : {1'b0, cur_sub_groups};
  wire last_sub = (part != PART_WEIGHT) || (sub_index == LAST_SUB) || sub_end;

  wire sc_in_ready;
  wire of_in_ready;
  wire rs_in_ready;
  wire gb_in_ready;
  reg dest_ready;

  always @(*) begin
    case (part)
      PART_SCALE: dest_ready = sc_in_ready;
      PART_OFFSET: dest_ready = of_in_ready;
      PART_RESID: dest_ready = rs_in_ready;
      default: dest_ready = gb_in_ready;
    endcase
  end

  wire can_go = cur_valid && !stopped && !draining && !short_pend && dest_ready;
  wire go = can_go && head_valid;
  wire commit;  // go without an error in the beat

  assign head_pop = head_valid && (draining || (can_go && last_sub));
  wire beat_take = head_pop && !draining;
  wire tile_done = beat_take && tile_end;
  wire cur_load = nxt_valid && (!cur_valid || tile_done);

  wire [ADDR_W-1:0] job_addr = job_info[cur_slot][PRS_JI_W_ADDR+:ADDR_W];
  wire [ADDR_W-1:0] beat_addr = cur_job_head ? job_addr : next_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid <= 1'b0;
    end else if (prs_seq_flush) begin
      nxt_valid <= 1'b0;
    end else if (tc_take) begin
      nxt_valid <= 1'b1;
    end else if (cur_load) begin
      nxt_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tc_take) begin
      nxt_tc     <= prs_seq_tc_dec;
      nxt_scales <= tc_scales;
      nxt_groups <= tc_part_groups;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid         <= 1'b0;
      cur_slot          <= 1'b0;
      cur_job_head      <= 1'b0;
      cur_job_last      <= 1'b0;
      cur_weight_first  <= 1'b0;
      cur_ms_left       <= 5'd0;
      cur_mo_left       <= 4'd0;
      cur_mr_left       <= 6'd0;
      cur_wt_left       <= 9'd0;
      cur_scales_left   <= 10'd0;
      cur_res_rows_left <= 9'd0;
      cur_groups_left   <= 15'd0;
      cur_pack          <= 2'd0;
      cur_group_count   <= 7'd0;
      cur_packed        <= 1'b0;
      cur_rows          <= 9'd0;
      next_addr         <= {ADDR_W{1'b0}};
      sub               <= 2'd0;
    end else if (prs_seq_flush) begin
      cur_valid    <= 1'b0;
      cur_job_head <= 1'b0;
      cur_ms_left  <= 5'd0;
      cur_mo_left  <= 4'd0;
      cur_mr_left  <= 6'd0;
      cur_wt_left  <= 9'd0;
      sub          <= 2'd0;
    end else begin
      if (commit && (part == PART_WEIGHT)) begin
        sub <= last_sub ? 2'd0 : sub_index + 2'd1;
        cur_groups_left <= sub_end ? 15'd0 : cur_groups_left - sub_groups_wide;
      end
      if (beat_take) begin
        next_addr    <= beat_addr + BEAT_STRIDE;
        cur_job_head <= 1'b0;
        if (part == PART_SCALE) begin
          cur_ms_left     <= cur_ms_left - 5'd1;
          cur_scales_left <= (cur_scales_left > SCALE_STEP) ? cur_scales_left - SCALE_STEP : 10'd0;
        end
        if (part == PART_OFFSET) begin
          cur_mo_left <= cur_mo_left - 4'd1;
        end
        if (part == PART_RESID) begin
          cur_mr_left <= cur_mr_left - 6'd1;
          cur_res_rows_left <= (cur_res_rows_left > RES_ROW_STEP) ?
                               cur_res_rows_left - RES_ROW_STEP : 9'd0;
        end
        if (part == PART_WEIGHT) begin
          cur_wt_left <= cur_wt_left - 9'd1;
          cur_weight_first <= 1'b0;
        end
      end
      if (cur_load) begin
        cur_valid         <= 1'b1;
        cur_slot          <= nxt_tc[PRS_TC_SLOT];
        cur_job_head      <= nxt_tc[PRS_TC_JOB_FIRST];
        cur_job_last      <= nxt_tc[PRS_TC_JOB_LAST];
        cur_weight_first  <= 1'b1;
        cur_ms_left       <= nxt_tc[PRS_TC_MS_BEATS+:5];
        cur_mo_left       <= (BUILD_R != 0) ? nxt_tc[PRS_TC_MO_BEATS+:4] : 4'd0;
        cur_mr_left       <= (BUILD_R != 0) ? nxt_tc[PRS_TC_MR_BEATS+:6] : 6'd0;
        cur_wt_left       <= nxt_tc[PRS_TC_WT_BEATS+:9];
        cur_scales_left   <= nxt_scales;
        cur_res_rows_left <= nxt_tc[PRS_TC_ROWS+:9];
        cur_groups_left   <= nxt_groups;
        cur_pack          <= nxt_tc[PRS_TC_PACK+:2];
        cur_group_count   <= nxt_tc[PRS_TC_GROUPS+:7];
        cur_packed        <= nxt_tc[PRS_TC_PACKED];
        cur_rows          <= nxt_tc[PRS_TC_ROWS+:9];
      end else if (tile_done) begin
        cur_valid <= 1'b0;
      end
    end
  end

  // BEAT CHECKS
  wire [5:0] scale_count = (cur_scales_left > SCALE_STEP) ? 6'd32 : cur_scales_left[5:0];
  wire [2:0] res_rows = (cur_res_rows_left > RES_ROW_STEP) ? 3'd7 : cur_res_rows_left[2:0];
  wire [6:0] weight_groups = (cur_groups_left > GROUP_CAP) ? 7'd96 : cur_groups_left[6:0];

  reg [SCALES_PER_BEAT-1:0] scale_valid;
  reg [RES_ROWS_PER_BEAT-1:0] row_valid;
  // Five-trit checks read the group of each byte's first trit only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRS_GPB_5T-1:0] group_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  integer i;

  always @(*) begin
    for (i = 0; i < SCALES_PER_BEAT; i = i + 1) begin
      scale_valid[i] = (i < scale_count);
    end
    for (i = 0; i < RES_ROWS_PER_BEAT; i = i + 1) begin
      row_valid[i] = (i < res_rows);
    end
    for (i = 0; i < PRS_GPB_5T; i = i + 1) begin
      group_valid[i] = (i < weight_groups);
    end
  end

  // Two-bit code 11 and five-trit bytes 243 to 255 are illegal. A five-trit
  // byte is checked when its first trit belongs to a group of the part.
  wire [PRS_BEAT_BYTES-1:0] bad_2bit;
  wire [PRS_BEAT_BYTES-1:0] bad_5t;
  wire [PRS_BEAT_BYTES-1:0] meta_bad;
  wire [PRS_BEAT_BYTES-1:0] meta_nan;
  genvar b;

  generate
    for (b = 0; b < PRS_BEAT_BYTES; b = b + 1) begin : g_code
      wire [7:0] code = head_data[8*b+:8];
      wire two_bit_bad = (code[1:0] == 2'b11) || (code[3:2] == 2'b11) ||
                         (code[5:4] == 2'b11) || (code[7:6] == 2'b11);
      assign bad_2bit[b] = group_valid[b] && two_bit_bad;
      assign bad_5t[b]   = group_valid[(5*b)/4] && (code >= 8'd243);
    end
  endgenerate

  prs_dec_meta #(
      .BUILD_R(BUILD_R)
  ) u_meta (
      .beat       (head_data),
      .is_scale   (part == PART_SCALE),
      .is_resid   (part == PART_RESID),
      .scale_valid(scale_valid),
      .row_valid  (row_valid),
      .bad_byte   (meta_bad),
      .nan_byte   (meta_nan)
  );

  wire [PRS_BEAT_BYTES-1:0] weight_bad = (cur_pack == PRS_PACK_2BIT) ? bad_2bit :
                                         (cur_pack == PRS_PACK_5T) ? bad_5t : {PRS_BEAT_BYTES{1'b0}};
  wire [PRS_BEAT_BYTES-1:0] bad = (part == PART_WEIGHT) ? weight_bad : meta_bad;
  wire resp_err = head_resp[1];
  wire long_now = layout_end && !head_last;
  wire error_now = first_sub && (resp_err || (|bad) || long_now);

  // A stream that ends before its layout is short at its first missing beat,
  // so its last beat is taken as usual and ends its tile if it is the tile's
  // last. The error is reported once the tile of the missing beat is current.
  wire stream_cut = beat_take && head_last && !layout_end && !error_now;
  wire short_go = short_pend && cur_valid && !stopped && !draining;

  wire [LEN_W-1:0] job_len = job_info[cur_slot][PRS_JI_W_LEN+:LEN_W];
  wire [ADDR_W-1:0] short_loc = job_addr + {{(ADDR_W - LEN_W) {1'b0}}, job_len};
  wire [ADDR_W-1:0] long_loc = beat_addr + BEAT_STRIDE;

  // FIRST FLAGGED BYTE
  function automatic [5:0] first_byte(input [PRS_BEAT_BYTES-1:0] flags);
    reg [7:0] any;
    reg [23:0] low;
    integer chunk;
    integer bit_index;
    begin
      any = 8'd0;
      low = 24'd0;
      for (chunk = 0; chunk < 8; chunk = chunk + 1) begin
        any[chunk] = |flags[8*chunk+:8];
        for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
          if (flags[8*chunk+bit_index]) begin
            low[3*chunk+:3] = bit_index[2:0];
          end
        end
      end
      first_byte = 6'd0;
      for (chunk = 7; chunk >= 0; chunk = chunk - 1) begin
        if (any[chunk]) begin
          first_byte = {chunk[2:0], low[3*chunk+:3]};
        end
      end
    end
  endfunction

  wire [5:0] bad_index = first_byte(bad);
  reg [7:0] error_code;
  reg [ADDR_W-1:0] error_loc;

  always @(*) begin
    error_code = PRS_ERR_NONE;
    error_loc  = {ADDR_W{1'b0}};
    if (short_pend) begin
      error_code = PRS_ERR_W_SHORT;
      error_loc  = short_loc;
    end else if (resp_err) begin
      error_code = PRS_ERR_W_READ;
      error_loc  = beat_addr;
    end else if (|bad) begin
      error_loc = {beat_addr[ADDR_W-1:6], bad_index};
      case (part)
        PART_WEIGHT: error_code = PRS_ERR_W_CODE;
        PART_SCALE: error_code = PRS_ERR_W_SCALE;
        default: error_code = meta_nan[bad_index] ? PRS_ERR_W_RES_NAN : PRS_ERR_W_RES_INDEX;
      endcase
    end else if (long_now) begin
      error_code = PRS_ERR_W_LONG;
      error_loc  = long_loc;
    end
  end

  assign commit = go && !error_now;
  wire report_error = (go && error_now) || short_go;
  wire report = report_error || (go && tile_end && last_sub);

  // STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_dec_st_valid <= 1'b0;
      prs_dec_st_slot  <= 1'b0;
      prs_dec_st_code  <= 8'd0;
      prs_dec_st_loc   <= {ADDR_W{1'b0}};
      stopped          <= 1'b0;
      draining         <= 1'b0;
      short_pend       <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_dec_st_valid <= 1'b0;
      stopped          <= 1'b0;
      draining         <= 1'b0;
      short_pend       <= 1'b0;
    end else begin
      prs_dec_st_valid <= report;
      if (report) begin
        prs_dec_st_slot <= cur_slot;
        prs_dec_st_code <= report_error ? error_code : PRS_ERR_NONE;
        prs_dec_st_loc  <= report_error ? error_loc : {ADDR_W{1'b0}};
      end
      if (report_error) begin
        stopped <= 1'b1;
      end
      if (stream_cut) begin
        short_pend <= 1'b1;
      end
      // Beats past a long layout are read up to the job's last. With sub-beats
      // the beat found long is still on the input and is read the same way.
      if (go && error_now && (error_code == PRS_ERR_W_LONG)) begin
        draining <= 1'b1;
      end else if (draining && head_valid && head_last) begin
        draining <= 1'b0;
      end
    end
  end

  // SUB-BEAT COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_sub_groups <= 8'd0;
      cur_sub_end    <= 1'b1;
    end else if (!prs_seq_flush) begin
      if (cur_load) begin
        cur_sub_groups <= nxt_sub_groups;
        cur_sub_end    <= (nxt_groups <= nxt_sub_groups_wide);
      end else if (commit && (part == PART_WEIGHT)) begin
        cur_sub_end <= (cur_groups_left <= {sub_groups_wide[13:0], 1'b0});
      end
    end
  end

  // METADATA OUTPUTS
  localparam [1:0] META_FULL = META_DEPTH[1:0];

  wire [1:0] sc_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] of_count;  // checker tap in build D
  wire [1:0] rs_count;  // checker tap in build D
  /* verilator lint_on UNUSEDSIGNAL */

  assign sc_in_ready = (sc_count != META_FULL);
  wire sc_push = commit && (part == PART_SCALE) && sc_in_ready;

  prs_gated_fifo #(
      .WIDTH  (PRS_BEAT_W),
      .DEPTH  (META_DEPTH),
      .COUNT_W(2),
      .PRELOAD(1)
  ) u_sc_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (prs_seq_flush),
      .push     (sc_push),
      .push_data(head_data),
      .pop      (prs_dec_sc_valid && prs_dq_sc_ready),
      .valid    (prs_dec_sc_valid),
      .count    (sc_count),
      .head     (prs_dec_sc_data)
  );

  generate
    if (BUILD_R != 0) begin : g_cor
      assign of_in_ready = (of_count != META_FULL);
      assign rs_in_ready = (rs_count != META_FULL);
      wire of_push = commit && (part == PART_OFFSET) && of_in_ready;
      wire rs_push = commit && (part == PART_RESID) && rs_in_ready;

      prs_gated_fifo #(
          .WIDTH  (PRS_BEAT_W),
          .DEPTH  (META_DEPTH),
          .COUNT_W(2),
          .PRELOAD(1)
      ) u_of_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (prs_seq_flush),
          .push     (of_push),
          .push_data(head_data),
          .pop      (prs_dec_of_valid && prs_cor_of_ready),
          .valid    (prs_dec_of_valid),
          .count    (of_count),
          .head     (prs_dec_of_data)
      );

      prs_gated_fifo #(
          .WIDTH  (PRS_BEAT_W),
          .DEPTH  (META_DEPTH),
          .COUNT_W(2),
          .PRELOAD(1)
      ) u_rs_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (prs_seq_flush),
          .push     (rs_push),
          .push_data(head_data),
          .pop      (prs_dec_rs_valid && prs_cor_rs_ready),
          .valid    (prs_dec_rs_valid),
          .count    (rs_count),
          .head     (prs_dec_rs_data)
      );
    end else begin : g_no_cor
      assign of_in_ready = 1'b1;
      assign rs_in_ready = 1'b1;
      assign prs_dec_of_valid = 1'b0;
      assign prs_dec_of_data = {PRS_BEAT_W{1'b0}};
      assign prs_dec_rs_valid = 1'b0;
      assign prs_dec_rs_data = {PRS_BEAT_W{1'b0}};
      assign of_count = 2'd0;
      assign rs_count = 2'd0;
    end
  endgenerate

  // LANE ROWS
  wire [SUB_W-1:0] sub_beat = head_data[SUB_W*sub_index+:SUB_W];
  wire [LANES*PRS_GROUP_W-1:0] sub_decoded;

  prs_dec_unpack #(
      .LANES(LANES)
  ) u_unpack (
      .sub_beat(sub_beat),
      .pack    (cur_pack),
      .groups  (sub_decoded)
  );

  // The tile-end tag and the occupancy counts are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lr_tile_end;
  wire gb_skid;
  wire [8:0] gb_count;
  wire [1:0] gb_tiles;
  wire [1:0] gb_sub_row;
  /* verilator lint_on UNUSEDSIGNAL */

  prs_dec_gearbox #(
      .LANES(LANES)
  ) u_gearbox (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (prs_seq_flush),
      .in_push       (commit && (part == PART_WEIGHT)),
      .in_ready      (gb_in_ready),
      .in_groups     (sub_decoded),
      .in_count      (sub_count),
      .in_first      (cur_weight_first && first_sub),
      .in_group_count(cur_group_count),
      .in_packed     (cur_packed),
      .in_rows       (cur_rows),
      .lr_valid      (prs_dec_lr_valid),
      .lr_ready      (prs_lut_lr_ready),
      .lr_data       (prs_dec_lr_data),
      .lr_tile_end   (lr_tile_end),
      .skid_valid    (gb_skid),
      .queue_count   (gb_count),
      .tile_count    (gb_tiles),
      .sub_row       (gb_sub_row)
  );

endmodule
