module pmap_crc
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       pipe_en,
    input  crc_reg_raw_t         [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs,
    input  logic                                       ctrl_bank_active,
    input  logic                                       ctrl_crc_generate_start,
    output logic                                       crc_ctrl_generate_done,
    input  crc_request_t                               decompress_crc_ir_request_s16,
    output crc_result_t                                crc_decompress_ir_result_s19,
    input  crc_request_t                               decompress_crc_base_request_s21,
    output crc_result_t                                crc_decompress_base_result_s23,
    input  crc_request_t                               compress_crc_out_request_s26,
    output crc_result_t                                crc_compress_out_result_s29,
    input  crc_columns_request_t                       ctx_crc_columns_request_s23,
    output crc_columns_result_t                        crc_ctx_columns_result_s24
);

  crc_constants_t [1:0] constgen_lane_constants;

  pmap_crc_constgen u_constgen (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_crc_regs          (ctrl_crc_regs),
      .ctrl_bank_active       (ctrl_bank_active),
      .ctrl_crc_generate_start(ctrl_crc_generate_start),
      .crc_ctrl_generate_done (crc_ctrl_generate_done),
      .constgen_lane_constants(constgen_lane_constants)
  );

  // ir check
  pmap_crc_lane u_ir_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .constgen_lane_constants(constgen_lane_constants),
      .requester_lane_request (decompress_crc_ir_request_s16),
      .lane_requester_result  (crc_decompress_ir_result_s19)
  );

  // decompressor base term
  pmap_crc_base_lane u_base_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .constgen_lane_constants(constgen_lane_constants),
      .requester_lane_request (decompress_crc_base_request_s21),
      .lane_requester_result  (crc_decompress_base_result_s23)
  );

  // compressor output
  pmap_crc_lane u_out_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .constgen_lane_constants(constgen_lane_constants),
      .requester_lane_request (compress_crc_out_request_s26),
      .lane_requester_result  (crc_compress_out_result_s29)
  );

  pmap_crc_columns u_columns (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_en                   (pipe_en),
      .constgen_columns_constants(constgen_lane_constants),
      .requester_columns_request (ctx_crc_columns_request_s23),
      .columns_requester_result  (crc_ctx_columns_result_s24)
  );

endmodule
