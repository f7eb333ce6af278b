// Activation intake as the sequencer sees it, with the status fields read only under their valid.
module prs_act_absmax_view (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         prs_seq_act_r_valid,
    input  wire [511:0] prs_seq_act_r_data,
    input  wire [  1:0] prs_seq_act_r_resp,
    output wire         prs_act_tag_pop,
    input  wire [ 39:0] prs_act_tag_addr,
    input  wire [  3:0] prs_act_tag_len,
    input  wire [  9:0] prs_act_tag_beat,
    input  wire [  2:0] prs_act_tag_token,
    input  wire         prs_act_tag_slot,
    input  wire         prs_act_tag_pass,
    input  wire         prs_act_tag_tlast,
    input  wire         prs_act_tag_jlast,
    input  wire [  5:0] prs_act_tag_nlast,
    input  wire         prs_act_accept,
    input  wire         prs_seq_act_slot,
    output wire         prs_act_quant_valid_s3,
    output wire [511:0] prs_act_data_s3,
    output wire [ 31:0] prs_act_mask_s3,
    output wire         prs_act_slot_s3,
    output wire [  2:0] prs_act_token_s3,
    output wire         prs_act_first_s3,
    output wire         prs_act_tlast_s3,
    output wire [255:0] prs_act_absmax,
    output wire [ 15:0] prs_act_absmax_done,
    output wire         view_st_valid,
    output wire         view_st_slot,
    output wire [  7:0] view_st_code,
    output wire [ 39:0] view_st_loc,
    output wire         prs_act_halt,
    input  wire         prs_seq_flush_req,
    input  wire         prs_seq_flush
);

  wire        st_valid;
  wire        st_slot;
  wire [ 7:0] st_code;
  wire [39:0] st_loc;

  prs_act_absmax u_absmax (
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
      .prs_act_st_valid      (st_valid),
      .prs_act_st_slot       (st_slot),
      .prs_act_st_code       (st_code),
      .prs_act_st_loc        (st_loc),
      .prs_act_halt          (prs_act_halt),
      .prs_seq_flush_req     (prs_seq_flush_req),
      .prs_seq_flush         (prs_seq_flush)
  );

  assign view_st_valid = st_valid;
  assign view_st_slot  = st_valid & st_slot;
  assign view_st_code  = {8{st_valid}} & st_code;
  assign view_st_loc   = {40{st_valid}} & st_loc;

endmodule
