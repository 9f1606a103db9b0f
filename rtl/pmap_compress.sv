module pmap_compress
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_compress_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pipe_en,
    input  profile_raw_t     [1:0][PROFILES-1:0] ctrl_profile_table,
    input  format_raw_t      [1:0][ FORMATS-1:0] ctrl_format_table,
    input  logic                                 ctrl_bank_active,
    input  logic                                 ctrl_crc_generate_start,
    input  phv_t                                 parser_class_phv_s12,
    input  pkt_ctrl_t                            class_lookup_ctrl_s15,
    input  phv_t                                 class_lookup_phv_s15,
    output logic                                 compress_lookup_fit_s15,
    output ctx_comp_prep_t                       compress_ctx_prep_s23,
    input  pkt_ctrl_t                            ctx_compress_ctrl_s25,
    input  phv_t                                 ctx_compress_phv_s25,
    input  ctx_comp_result_t                     ctx_compress_result_s25,
    output crc_request_t                         compress_crc_out_request_s26,
    input  crc_result_t                          crc_compress_out_result_s29,
    output pkt_ctrl_t                            compress_action_ctrl_s34,
    output phv_t                                 compress_action_phv_s34,
    output edit_t                                compress_action_edit_s34
);

  localparam int unsigned SIDE_STAGES = 2;

  // reciprocals of the profiles' strides, made at commit
  comp_reciprocal_t [1:0][PROFILES-1:0] reciprocal_prepare_table;
  // observed by the bound checker at the bank flip
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 reciprocal_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  pmap_compress_reciprocal u_reciprocal (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_profile_table      (ctrl_profile_table),
      .ctrl_bank_active        (ctrl_bank_active),
      .ctrl_crc_generate_start (ctrl_crc_generate_start),
      .reciprocal_prepare_table(reciprocal_prepare_table),
      .reciprocal_busy         (reciprocal_busy)
  );

  // profile fit, S13 to S15
  logic fit_prepare_extension_s15;

  pmap_compress_fit u_fit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_en                  (pipe_en),
      .ctrl_profile_table       (ctrl_profile_table),
      .ctrl_format_table        (ctrl_format_table),
      .parser_class_phv_s12     (parser_class_phv_s12),
      .class_lookup_ctrl_s15    (class_lookup_ctrl_s15),
      .compress_lookup_fit_s15  (compress_lookup_fit_s15),
      .fit_prepare_extension_s15(fit_prepare_extension_s15)
  );

  // preparation, S16 to S23
  comp_side_t prepare_pack_side_s23;

  pmap_compress_prepare u_prepare (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_en                  (pipe_en),
      .ctrl_profile_table       (ctrl_profile_table),
      .ctrl_format_table        (ctrl_format_table),
      .reciprocal_prepare_table (reciprocal_prepare_table),
      .class_lookup_ctrl_s15    (class_lookup_ctrl_s15),
      .class_lookup_phv_s15     (class_lookup_phv_s15),
      .fit_prepare_fit_s15      (compress_lookup_fit_s15),
      .fit_prepare_extension_s15(fit_prepare_extension_s15),
      .compress_ctx_prep_s23    (compress_ctx_prep_s23),
      .prepare_pack_side_s23    (prepare_pack_side_s23)
  );

  // the packing's own copy of the preparation waits out the loop, S24 and S25
  comp_side_t prepare_pack_side_s25;
  logic       side_valid_s25;

  pmap_pipe_delay #(
      .STAGES(SIDE_STAGES),
      .WIDTH ($bits(comp_side_t))
  ) u_side_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (prepare_pack_side_s23.prep.valid),
      .in_data  (prepare_pack_side_s23),
      .out_valid(side_valid_s25),
      .out_data (prepare_pack_side_s25)
  );

  // packing, S26 to S34
  comp_side_t pack_side_s25;

  always_comb begin
    pack_side_s25 = prepare_pack_side_s25;
    pack_side_s25.prep.valid = side_valid_s25;
  end

  pmap_compress_pack u_pack (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .pipe_en                     (pipe_en),
      .ctrl_format_table           (ctrl_format_table),
      .ctx_compress_ctrl_s25       (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25        (ctx_compress_phv_s25),
      .ctx_compress_result_s25     (ctx_compress_result_s25),
      .prepare_pack_side_s25       (pack_side_s25),
      .compress_crc_out_request_s26(compress_crc_out_request_s26),
      .crc_compress_out_result_s29 (crc_compress_out_result_s29),
      .compress_action_ctrl_s34    (compress_action_ctrl_s34),
      .compress_action_phv_s34     (compress_action_phv_s34),
      .compress_action_edit_s34    (compress_action_edit_s34)
  );

endmodule
