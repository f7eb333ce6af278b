// Activation beat intake: value checks, per-token absmax and job status.
module prs_act_absmax (
    clk,
    rst_n,
    prs_seq_act_r_valid,
    prs_seq_act_r_data,
    prs_seq_act_r_resp,
    prs_act_tag_pop,
    prs_act_tag_addr,
    prs_act_tag_len,
    prs_act_tag_beat,
    prs_act_tag_token,
    prs_act_tag_slot,
    prs_act_tag_pass,
    prs_act_tag_tlast,
    prs_act_tag_jlast,
    prs_act_tag_nlast,
    prs_act_accept,
    prs_seq_act_slot,
    prs_act_quant_valid_s3,
    prs_act_data_s3,
    prs_act_mask_s3,
    prs_act_slot_s3,
    prs_act_token_s3,
    prs_act_first_s3,
    prs_act_tlast_s3,
    prs_act_absmax,
    prs_act_absmax_done,
    prs_act_st_valid,
    prs_act_st_slot,
    prs_act_st_code,
    prs_act_st_loc,
    prs_act_halt,
    prs_seq_flush_req,
    prs_seq_flush
);

  parameter integer ADDR_W = 40;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "prs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES_PER_BEAT = 32;
  localparam integer VALUE_W = 16;
  localparam integer KEY_W = 15;  // exponent and mantissa, compared as one integer
  localparam integer TOKEN_W = 3;
  localparam integer BEAT_W = 10;
  localparam integer LEN_W = 4;
  localparam integer NLAST_W = 6;
  localparam integer SLOT_TOKENS = 2 * PRS_MAX_BATCH;
  localparam [7:0] EXP_MAX = 8'hff;

  input wire clk;
  input wire rst_n;
  input wire prs_seq_act_r_valid;
  input wire [PRS_BEAT_W-1:0] prs_seq_act_r_data;
  input wire [1:0] prs_seq_act_r_resp;
  output wire prs_act_tag_pop;
  input wire [ADDR_W-1:0] prs_act_tag_addr;
  input wire [LEN_W-1:0] prs_act_tag_len;
  input wire [BEAT_W-1:0] prs_act_tag_beat;
  input wire [TOKEN_W-1:0] prs_act_tag_token;
  input wire prs_act_tag_slot;
  input wire prs_act_tag_pass;
  input wire prs_act_tag_tlast;
  input wire prs_act_tag_jlast;
  input wire [NLAST_W-1:0] prs_act_tag_nlast;
  input wire prs_act_accept;
  input wire prs_seq_act_slot;
  output wire prs_act_quant_valid_s3;
  output reg [PRS_BEAT_W-1:0] prs_act_data_s3;
  output reg [LANES_PER_BEAT-1:0] prs_act_mask_s3;
  output reg prs_act_slot_s3;
  output reg [TOKEN_W-1:0] prs_act_token_s3;
  output reg prs_act_first_s3;
  output reg prs_act_tlast_s3;
  output reg [SLOT_TOKENS*VALUE_W-1:0] prs_act_absmax;
  output reg [SLOT_TOKENS-1:0] prs_act_absmax_done;
  output reg prs_act_st_valid;
  output reg prs_act_st_slot;
  output reg [7:0] prs_act_st_code;
  output reg [ADDR_W-1:0] prs_act_st_loc;
  output reg prs_act_halt;
  input wire prs_seq_flush_req;
  input wire prs_seq_flush;

  integer lane;

  // R INTAKE
  // The arbiter holds RREADY high, so a beat is tracked even when it is
  // dropped after an error or under a flush request.
  reg [LEN_W-1:0] burst_beat;
  wire burst_end = (burst_beat == prs_act_tag_len);
  wire err_s3;
  wire take = prs_seq_act_r_valid && !prs_act_halt && !prs_seq_flush_req && !err_s3;

  assign prs_act_tag_pop = prs_seq_act_r_valid && burst_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beat <= {LEN_W{1'b0}};
    end else if (prs_seq_flush) begin
      burst_beat <= {LEN_W{1'b0}};
    end else if (prs_seq_act_r_valid) begin
      burst_beat <= burst_end ? {LEN_W{1'b0}} : burst_beat + 1'b1;
    end
  end

  // STAGE 1: BEAT AND TAG
  reg prs_act_valid_s1;
  reg [PRS_BEAT_W-1:0] prs_act_data_s1;
  reg prs_act_rerr_s1;
  reg [ADDR_W-1:0] prs_act_addr_s1;
  reg prs_act_slot_s1;
  reg [TOKEN_W-1:0] prs_act_token_s1;
  reg prs_act_pass_s1;
  reg prs_act_first_s1;
  reg prs_act_tlast_s1;
  reg prs_act_jlast_s1;
  reg [NLAST_W-1:0] prs_act_count_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_valid_s1 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_valid_s1 <= 1'b0;
    end else begin
      prs_act_valid_s1 <= take;
    end
  end

  // The stage registers below load on every cycle and are read only under
  // their valid. The pipeline never stalls, so an enable would only add a mux
  // per flop.
  always @(posedge clk) begin
    prs_act_data_s1  <= prs_seq_act_r_data;
    prs_act_rerr_s1  <= (prs_seq_act_r_resp != PRS_RESP_OKAY);
    prs_act_addr_s1  <= prs_act_tag_addr + {{(ADDR_W - LEN_W - 6) {1'b0}}, burst_beat, 6'd0};
    prs_act_slot_s1  <= prs_act_tag_slot;
    prs_act_token_s1 <= prs_act_tag_token;
    prs_act_pass_s1  <= prs_act_tag_pass;
    prs_act_first_s1 <= (prs_act_tag_beat == {BEAT_W{1'b0}}) && (burst_beat == {LEN_W{1'b0}});
    prs_act_tlast_s1 <= prs_act_tag_tlast && burst_end;
    prs_act_jlast_s1 <= prs_act_tag_jlast && burst_end;
    prs_act_count_s1 <= (prs_act_tag_tlast && burst_end) ? prs_act_tag_nlast : 6'd32;
  end

  // STAGE 2: LANE DECODE
  reg prs_act_valid_s2;
  reg [PRS_BEAT_W-1:0] prs_act_data_s2;
  reg [LANES_PER_BEAT-1:0] prs_act_mask_s2;
  reg [LANES_PER_BEAT-1:0] prs_act_bad_s2;
  reg prs_act_rerr_s2;
  reg [ADDR_W-1:0] prs_act_addr_s2;
  reg prs_act_slot_s2;
  reg [TOKEN_W-1:0] prs_act_token_s2;
  reg prs_act_pass_s2;
  reg prs_act_first_s2;
  reg prs_act_tlast_s2;
  reg prs_act_jlast_s2;

  reg [LANES_PER_BEAT-1:0] mask_s1;
  reg [LANES_PER_BEAT-1:0] bad_s1;

  always @(*) begin
    for (lane = 0; lane < LANES_PER_BEAT; lane = lane + 1) begin
      mask_s1[lane] = (lane < prs_act_count_s1);
      bad_s1[lane]  = mask_s1[lane] && (prs_act_data_s1[lane*VALUE_W+7+:8] == EXP_MAX);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_valid_s2 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_valid_s2 <= 1'b0;
    end else begin
      prs_act_valid_s2 <= prs_act_valid_s1 && !err_s3;
    end
  end

  always @(posedge clk) begin
    prs_act_data_s2  <= prs_act_data_s1;
    prs_act_mask_s2  <= mask_s1;
    prs_act_bad_s2   <= bad_s1;
    prs_act_rerr_s2  <= prs_act_rerr_s1;
    prs_act_addr_s2  <= prs_act_addr_s1;
    prs_act_slot_s2  <= prs_act_slot_s1;
    prs_act_token_s2 <= prs_act_token_s1;
    prs_act_pass_s2  <= prs_act_pass_s1;
    prs_act_first_s2 <= prs_act_first_s1;
    prs_act_tlast_s2 <= prs_act_tlast_s1;
    prs_act_jlast_s2 <= prs_act_jlast_s1;
  end

  // STAGE 3: FIRST BAD VALUE, MAX TO FOUR
  reg prs_act_valid_s3;
  reg [4*KEY_W-1:0] prs_act_quad_s3;
  reg prs_act_bad_s3;
  reg [4:0] prs_act_bad_lane_s3;
  reg prs_act_rerr_s3;
  reg [ADDR_W-1:0] prs_act_addr_s3;
  reg prs_act_pass_s3;
  reg prs_act_jlast_s3;

  reg [LANES_PER_BEAT*KEY_W-1:0] key_s2;
  reg [16*KEY_W-1:0] level1_s2;
  reg [8*KEY_W-1:0] level2_s2;
  reg [4*KEY_W-1:0] level3_s2;
  reg [4:0] bad_lane_s2;
  reg [3:0] group_bad_s2;
  reg [11:0] group_lane_s2;
  integer group;

  always @(*) begin
    // keys of finite values in K, zero for the rest
    for (lane = 0; lane < LANES_PER_BEAT; lane = lane + 1) begin
      if (prs_act_mask_s2[lane] && !prs_act_bad_s2[lane] &&
          (prs_act_data_s2[lane*VALUE_W+7+:8] != 8'd0)) begin
        key_s2[lane*KEY_W+:KEY_W] = prs_act_data_s2[lane*VALUE_W+:KEY_W];
      end else begin
        key_s2[lane*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      end
    end

    for (lane = 0; lane < 16; lane = lane + 1) begin
      level1_s2[lane*KEY_W+:KEY_W] =
          (key_s2[(2*lane)*KEY_W+:KEY_W] > key_s2[(2*lane+1)*KEY_W+:KEY_W]) ?
          key_s2[(2*lane)*KEY_W+:KEY_W] : key_s2[(2*lane+1)*KEY_W+:KEY_W];
    end
    for (lane = 0; lane < 8; lane = lane + 1) begin
      level2_s2[lane*KEY_W+:KEY_W] =
          (level1_s2[(2*lane)*KEY_W+:KEY_W] > level1_s2[(2*lane+1)*KEY_W+:KEY_W]) ?
          level1_s2[(2*lane)*KEY_W+:KEY_W] : level1_s2[(2*lane+1)*KEY_W+:KEY_W];
    end
    for (lane = 0; lane < 4; lane = lane + 1) begin
      level3_s2[lane*KEY_W+:KEY_W] =
          (level2_s2[(2*lane)*KEY_W+:KEY_W] > level2_s2[(2*lane+1)*KEY_W+:KEY_W]) ?
          level2_s2[(2*lane)*KEY_W+:KEY_W] : level2_s2[(2*lane+1)*KEY_W+:KEY_W];
    end

    // lowest lane wins, found per group of eight and then across groups
    bad_lane_s2 = 5'd0;
    for (group = 0; group < 4; group = group + 1) begin
      group_bad_s2[group] = |prs_act_bad_s2[group*8+:8];
      group_lane_s2[group*3+:3] = 3'd0;
      for (lane = 7; lane >= 0; lane = lane - 1) begin
        if (prs_act_bad_s2[group*8+lane]) begin
          group_lane_s2[group*3+:3] = lane[2:0];
        end
      end
    end
    for (group = 3; group >= 0; group = group - 1) begin
      if (group_bad_s2[group]) begin
        bad_lane_s2 = {group[1:0], group_lane_s2[group*3+:3]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_valid_s3 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_valid_s3 <= 1'b0;
    end else begin
      prs_act_valid_s3 <= prs_act_valid_s2 && !err_s3;
    end
  end

  always @(posedge clk) begin
    prs_act_quad_s3     <= level3_s2;
    prs_act_bad_s3      <= |prs_act_bad_s2;
    prs_act_bad_lane_s3 <= bad_lane_s2;
    prs_act_rerr_s3     <= prs_act_rerr_s2;
    prs_act_addr_s3     <= prs_act_addr_s2;
    prs_act_pass_s3     <= prs_act_pass_s2;
    prs_act_jlast_s3    <= prs_act_jlast_s2;
    prs_act_data_s3     <= prs_act_data_s2;
    prs_act_mask_s3     <= prs_act_mask_s2;
    prs_act_slot_s3     <= prs_act_slot_s2;
    prs_act_token_s3    <= prs_act_token_s2;
    prs_act_first_s3    <= prs_act_first_s2;
    prs_act_tlast_s3    <= prs_act_tlast_s2;
  end

  // An error response ranks before any value of its beat.
  assign err_s3 = prs_act_valid_s3 && (prs_act_rerr_s3 || prs_act_bad_s3);
  assign prs_act_quant_valid_s3 = prs_act_valid_s3 && prs_act_pass_s3 && !err_s3;

  // STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_st_valid <= 1'b0;
      prs_act_st_slot  <= 1'b0;
      prs_act_st_code  <= PRS_ERR_NONE;
      prs_act_st_loc   <= {ADDR_W{1'b0}};
      prs_act_halt     <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_st_valid <= 1'b0;
      prs_act_halt     <= 1'b0;
    end else begin
      prs_act_st_valid <= prs_act_valid_s3 && (err_s3 || prs_act_jlast_s3);
      if (prs_act_valid_s3 && (err_s3 || prs_act_jlast_s3)) begin
        prs_act_st_slot <= prs_act_slot_s3;
        if (prs_act_rerr_s3) begin
          prs_act_st_code <= PRS_ERR_X_READ;
          prs_act_st_loc  <= prs_act_addr_s3;
        end else if (prs_act_bad_s3) begin
          prs_act_st_code <= PRS_ERR_X_NONFINITE;
          prs_act_st_loc  <= prs_act_addr_s3 + {{(ADDR_W - 6) {1'b0}}, prs_act_bad_lane_s3, 1'b0};
        end else begin
          prs_act_st_code <= PRS_ERR_NONE;
          prs_act_st_loc  <= {ADDR_W{1'b0}};
        end
      end
      if (err_s3) begin
        prs_act_halt <= 1'b1;
      end
    end
  end

  // STAGE 4: BEAT MAX AND TOKEN MAX
  reg prs_act_valid_s4;
  reg [KEY_W-1:0] prs_act_beat_max_s4;
  reg prs_act_slot_s4;
  reg [TOKEN_W-1:0] prs_act_token_s4;
  reg prs_act_first_s4;
  reg prs_act_tlast_s4;
  reg [KEY_W-1:0] token_max;

  wire [KEY_W-1:0] pair_low_s3 = (prs_act_quad_s3[0+:KEY_W] > prs_act_quad_s3[KEY_W+:KEY_W]) ?
                                 prs_act_quad_s3[0+:KEY_W] : prs_act_quad_s3[KEY_W+:KEY_W];
  wire [KEY_W-1:0] pair_high_s3 =
      (prs_act_quad_s3[2*KEY_W+:KEY_W] > prs_act_quad_s3[3*KEY_W+:KEY_W]) ?
      prs_act_quad_s3[2*KEY_W+:KEY_W] : prs_act_quad_s3[3*KEY_W+:KEY_W];
  wire [KEY_W-1:0] run_max_s4 = (prs_act_first_s4 || (prs_act_beat_max_s4 > token_max)) ?
                                prs_act_beat_max_s4 : token_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_valid_s4 <= 1'b0;
    end else if (prs_seq_flush) begin
      prs_act_valid_s4 <= 1'b0;
    end else begin
      prs_act_valid_s4 <= prs_act_valid_s3 && !prs_act_pass_s3 && !err_s3;
    end
  end

  always @(posedge clk) begin
    prs_act_beat_max_s4 <= (pair_low_s3 > pair_high_s3) ? pair_low_s3 : pair_high_s3;
    prs_act_slot_s4     <= prs_act_slot_s3;
    prs_act_token_s4    <= prs_act_token_s3;
    prs_act_first_s4    <= prs_act_first_s3;
    prs_act_tlast_s4    <= prs_act_tlast_s3;
    if (prs_act_valid_s4) begin
      token_max <= run_max_s4;
    end
  end

  // PER-TOKEN ABSMAX
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_act_absmax      <= {(SLOT_TOKENS * VALUE_W) {1'b0}};
      prs_act_absmax_done <= {SLOT_TOKENS{1'b0}};
    end else if (prs_seq_flush) begin
      prs_act_absmax_done <= {SLOT_TOKENS{1'b0}};
    end else begin
      if (prs_act_accept) begin
        prs_act_absmax_done[prs_seq_act_slot*PRS_MAX_BATCH+:PRS_MAX_BATCH] <= {PRS_MAX_BATCH{1'b0}};
      end
      if (prs_act_valid_s4 && prs_act_tlast_s4) begin
        prs_act_absmax[{prs_act_slot_s4, prs_act_token_s4}*VALUE_W+:VALUE_W] <= {1'b0, run_max_s4};
        prs_act_absmax_done[{prs_act_slot_s4, prs_act_token_s4}] <= 1'b1;
      end
    end
  end

endmodule
