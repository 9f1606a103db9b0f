module pmap_top
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_lookup_pkg::lookup_result_t;
  import pmap_lookup_pkg::lookup_decomp_length_t;
  import pmap_decompress_pkg::decomp_fields_t;
  import pmap_decompress_pkg::decomp_result_t;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::ctx_comp_result_t;
  import pmap_ctx_pkg::ctx_key_t;
  import pmap_ctx_pkg::ctx_word_t;
(
    input logic clk,
    input logic rst_n,

    // terrestrial ingress
    input  logic                 s0_axis_tvalid,
    output logic                 s0_axis_tready,
    input  logic [   DATA_W-1:0] s0_axis_tdata,
    input  logic [   KEEP_W-1:0] s0_axis_tkeep,
    input  logic                 s0_axis_tlast,
    input  logic [USER_IN_W-1:0] s0_axis_tuser,

    // satellite ingress
    input  logic                 s1_axis_tvalid,
    output logic                 s1_axis_tready,
    input  logic [   DATA_W-1:0] s1_axis_tdata,
    input  logic [   KEEP_W-1:0] s1_axis_tkeep,
    input  logic                 s1_axis_tlast,
    input  logic [USER_IN_W-1:0] s1_axis_tuser,

    // terrestrial egress
    output logic                  m0_axis_tvalid,
    input  logic                  m0_axis_tready,
    output logic [    DATA_W-1:0] m0_axis_tdata,
    output logic [    KEEP_W-1:0] m0_axis_tkeep,
    output logic                  m0_axis_tlast,
    output logic [USER_OUT_W-1:0] m0_axis_tuser,

    // satellite egress
    output logic                  m1_axis_tvalid,
    input  logic                  m1_axis_tready,
    output logic [    DATA_W-1:0] m1_axis_tdata,
    output logic [    KEEP_W-1:0] m1_axis_tkeep,
    output logic                  m1_axis_tlast,
    output logic [USER_OUT_W-1:0] m1_axis_tuser,

    // feedback elements from the far end
    input  logic            s_fb_axis_tvalid,
    output logic            s_fb_axis_tready,
    input  logic [FB_W-1:0] s_fb_axis_tdata,

    // feedback elements to the far end
    output logic            m_fb_axis_tvalid,
    input  logic            m_fb_axis_tready,
    output logic [FB_W-1:0] m_fb_axis_tdata,

    // modem time of day
    input logic [TOD_W-1:0] tod,

    // control port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic irq
);

  // enable fan-out copies
  localparam int unsigned EN_FRONT = 0;
  localparam int unsigned EN_MIDDLE = 1;
  localparam int unsigned EN_BACK = 2;
  localparam int unsigned EN_CONTROL = 3;

  // stages from the engine's results to the deparser
  localparam int unsigned ACTION_SELECT_STAGES = 9;

  logic rst_n_sync;
  logic rst_n_sample;

  // global enable
  logic [PIPE_EN_COPIES-1:0] egress_pipe_en;

  // ports as arrays
  logic [PORTS-1:0] s_axis_tvalid;
  logic [PORTS-1:0] s_axis_tready;
  logic [PORTS-1:0][DATA_W-1:0] s_axis_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] s_axis_tkeep;
  logic [PORTS-1:0] s_axis_tlast;
  axis_user_in_t [PORTS-1:0] s_axis_tuser;
  logic [PORTS-1:0] m_axis_tvalid;
  logic [PORTS-1:0] m_axis_tready;
  logic [PORTS-1:0][DATA_W-1:0] m_axis_tdata;
  logic [PORTS-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic [PORTS-1:0] m_axis_tlast;
  axis_user_out_t [PORTS-1:0] m_axis_tuser;

  // control plane tables
  logic ctrl_bank_active;
  carrier_entry_t [1:0][CARRIERS-1:0] ctrl_carrier_table;
  parser_entry_t [1:0][PARSER_ENTRIES-1:0] ctrl_parser_table;
  class_entry_t [1:0][CLASS_ENTRIES-1:0] ctrl_class_table;
  profile_raw_t [1:0][PROFILES-1:0] ctrl_profile_table;
  format_raw_t [1:0][FORMATS-1:0] ctrl_format_table;
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs;
  logic ctrl_crc_generate_start;
  logic crc_ctrl_generate_done;

  // maintenance requests
  logic ctrl_ingress_maint_valid;
  logic ingress_ctrl_maint_ready;
  maint_t ctrl_ingress_maint;
  logic timebase_ingress_maint_valid;
  logic ingress_timebase_maint_ready;
  maint_t timebase_ingress_maint;

  // context readout
  logic ctx_ctrl_readout_valid;
  ctx_key_t ctx_ctrl_readout_key;
  ctx_word_t ctx_ctrl_readout_state;
  logic ctx_ctrl_readout_error;

  // ingress outputs
  pkt_ctrl_t ingress_parser_ctrl_s0;
  logic [HDR_W-1:0] ingress_parser_header_s0;
  maint_t ingress_parser_maint_s0;
  logic ingress_hdrbuf_wr_en;
  tag_t ingress_hdrbuf_wr_addr;
  logic [HDR_W-1:0] ingress_hdrbuf_wr_data;
  logic [PORTS-1:0] ingress_pbuf_wr_en;
  pbuf_addr_t [PORTS-1:0] ingress_pbuf_wr_addr;
  beat_t [PORTS-1:0] ingress_pbuf_wr_data;
  pbuf_addr_t [PORTS-1:0] realigner_ingress_pbuf_rd_ptr;
  logic ingress_ctrl_admit_valid;
  logic ingress_ctrl_admit_port;

  // parser outputs
  pkt_ctrl_t parser_class_ctrl_s12;
  phv_t parser_class_phv_s12;
  maint_t parser_class_maint_s12;
  parse_status_e parser_class_status_s12;

  // classifier outputs
  pkt_ctrl_t class_lookup_ctrl_s15;
  phv_t class_lookup_phv_s15;
  maint_t class_lookup_maint_s15;
  class_key_t class_lookup_key_s15;

  // crc lanes
  crc_request_t decompress_crc_ir_request_s16;
  crc_result_t crc_decompress_ir_result_s19;
  crc_request_t decompress_crc_base_request_s21;
  crc_result_t crc_decompress_base_result_s23;
  crc_request_t compress_crc_out_request_s26;
  crc_result_t crc_compress_out_result_s29;
  crc_columns_request_t ctx_crc_columns_request_s23;
  crc_columns_result_t crc_ctx_columns_result_s24;

  // decompressor unpack and crc images
  decomp_fields_t decomp_ctx_fields_s15;
  lookup_decomp_length_t decomp_lookup_length_s15;
  pkt_ctrl_t decomp_lookup_ctrl_s15;
  logic decomp_lookup_ir_fail_s19;

  // lookup results
  pkt_ctrl_t lookup_ctx_ctrl_s20;
  phv_t lookup_ctx_phv_s20;
  maint_t lookup_ctx_maint_s20;
  lookup_result_t lookup_ctx_result_s20;
  logic lookup_decomp_bank_s20;
  lookup_result_t lookup_decomp_result_s20;
  logic lookup_ctrl_table_timeout_valid;
  logic lookup_ctrl_stash_timeout_valid;
  maint_result_t lookup_ctrl_maint_result;

  // compressor preparation
  logic compress_lookup_fit_s15;
  ctx_comp_prep_t compress_ctx_prep_s23;

  // context engine results
  pkt_ctrl_t ctx_compress_ctrl_s25;
  phv_t ctx_compress_phv_s25;
  ctx_comp_result_t ctx_compress_result_s25;
  pkt_ctrl_t ctx_decomp_ctrl_s25;
  phv_t ctx_decomp_phv_s25;
  decomp_result_t ctx_decomp_result_s25;
  decomp_fields_t ctx_decomp_fields_s25;
  ctx_key_t ctx_decomp_key_s25;

  // action unit outputs
  pkt_ctrl_t compress_action_ctrl_s34;
  phv_t compress_action_phv_s34;
  edit_t compress_action_edit_s34;
  pkt_ctrl_t decomp_action_ctrl_s34;
  phv_t decomp_action_phv_s34;
  edit_t decomp_action_edit_s34;
  logic action_decomp_select_s25;
  logic action_decomp_select_s34;
  logic action_select_valid_s34;
  pkt_ctrl_t action_deparser_ctrl_s34;
  phv_t action_deparser_phv_s34;
  edit_t action_deparser_edit_s34;

  // deparser and realigner
  realign_req_t deparser_realigner_req_s41;
  logic [PORTS-1:0] realigner_egress_valid;
  beat_t [PORTS-1:0] realigner_egress_beat;
  axis_user_out_t [PORTS-1:0] realigner_egress_user;
  logic realigner_release_valid_s48;
  logic realigner_release_port_s48;
  tag_t realigner_release_tag_s48;
  logic realigner_release_drop_s48;
  count_event_t realigner_ctrl_event_s48;

  // time base
  epoch_t timebase_epoch;
  logic [LOCATION_W-1:0] timebase_sweep_ptr;
  logic timebase_stash_visit_valid;
  logic [STASH_W-1:0] timebase_stash_visit_index;
  logic timebase_lookup_visit_valid;
  logic [LOCATION_W-1:0] timebase_lookup_visit_location;
  logic [EPOCH_W:0] timebase_lookup_visit_entry;
  logic timebase_lookup_invalidate_ready;
  logic timebase_lookup_clear_valid;
  logic [BUCKET_W-1:0] timebase_lookup_clear_bucket;
  logic timebase_init_done;

  // lookup side of the time base
  logic lookup_timebase_copy_wr_en;
  logic [LOCATION_W-1:0] lookup_timebase_copy_wr_addr;
  sweep_copy_words_t lookup_timebase_copy_wr_data;
  logic lookup_timebase_invalidate_valid;
  maint_t lookup_timebase_invalidate;
  logic lookup_ctrl_learn_valid;
  logic lookup_ctrl_learn_port;
  logic lookup_ctrl_no_room_valid;

  // feedback channel
  logic feedback_ingress_valid;
  fb_element_t feedback_ingress_element;
  logic ingress_feedback_ready;
  logic ctx_feedback_valid;
  fb_element_t ctx_feedback_element;
  global_count_mask_t feedback_ctrl_count;
  global_count_mask_t lookup_ctrl_fb_count;
  global_count_mask_t ctx_ctrl_fb_count;
  global_count_mask_t fb_ctrl_count;

  // observation points, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic pipe_en;
  logic admit_valid_s0;
  logic admit_port_s0;
  tag_t admit_tag_s0;
  logic release_valid_s48;
  logic release_port_s48;
  tag_t release_tag_s48;
  logic release_drop_s48;
  /* verilator lint_on UNUSEDSIGNAL */

  // port mapping
  assign s_axis_tvalid = {s1_axis_tvalid, s0_axis_tvalid};
  assign s_axis_tdata = {s1_axis_tdata, s0_axis_tdata};
  assign s_axis_tkeep = {s1_axis_tkeep, s0_axis_tkeep};
  assign s_axis_tlast = {s1_axis_tlast, s0_axis_tlast};
  assign s_axis_tuser[0] = axis_user_in_t'(s0_axis_tuser);
  assign s_axis_tuser[1] = axis_user_in_t'(s1_axis_tuser);
  assign s0_axis_tready = s_axis_tready[0];
  assign s1_axis_tready = s_axis_tready[1];

  assign m_axis_tready = {m1_axis_tready, m0_axis_tready};
  assign m0_axis_tvalid = m_axis_tvalid[0];
  assign m0_axis_tdata = m_axis_tdata[0];
  assign m0_axis_tkeep = m_axis_tkeep[0];
  assign m0_axis_tlast = m_axis_tlast[0];
  assign m0_axis_tuser = m_axis_tuser[0];
  assign m1_axis_tvalid = m_axis_tvalid[1];
  assign m1_axis_tdata = m_axis_tdata[1];
  assign m1_axis_tkeep = m_axis_tkeep[1];
  assign m1_axis_tlast = m_axis_tlast[1];
  assign m1_axis_tuser = m_axis_tuser[1];

  assign pipe_en = egress_pipe_en[EN_CONTROL];

  // reset synchronizer
  pmap_reset_sync u_reset_sync (
      .clk         (clk),
      .rst_n_in    (rst_n),
      .rst_n_out   (rst_n_sync),
      .rst_n_sample(rst_n_sample)
  );

  // control plane
  pmap_ctrl u_ctrl (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .s_axil_awvalid                 (s_axil_awvalid),
      .s_axil_awready                 (s_axil_awready),
      .s_axil_awaddr                  (s_axil_awaddr),
      .s_axil_awprot                  (s_axil_awprot),
      .s_axil_wvalid                  (s_axil_wvalid),
      .s_axil_wready                  (s_axil_wready),
      .s_axil_wdata                   (s_axil_wdata),
      .s_axil_wstrb                   (s_axil_wstrb),
      .s_axil_bvalid                  (s_axil_bvalid),
      .s_axil_bready                  (s_axil_bready),
      .s_axil_bresp                   (s_axil_bresp),
      .s_axil_arvalid                 (s_axil_arvalid),
      .s_axil_arready                 (s_axil_arready),
      .s_axil_araddr                  (s_axil_araddr),
      .s_axil_arprot                  (s_axil_arprot),
      .s_axil_rvalid                  (s_axil_rvalid),
      .s_axil_rready                  (s_axil_rready),
      .s_axil_rdata                   (s_axil_rdata),
      .s_axil_rresp                   (s_axil_rresp),
      .irq                            (irq),
      .pipe_en                        (egress_pipe_en[EN_CONTROL]),
      .init_done                      (timebase_init_done),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_carrier_table             (ctrl_carrier_table),
      .ctrl_parser_table              (ctrl_parser_table),
      .ctrl_class_table               (ctrl_class_table),
      .ctrl_profile_table             (ctrl_profile_table),
      .ctrl_format_table              (ctrl_format_table),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .ctrl_ingress_maint_valid       (ctrl_ingress_maint_valid),
      .ctrl_ingress_maint             (ctrl_ingress_maint),
      .ingress_ctrl_maint_ready       (ingress_ctrl_maint_ready),
      .ctx_ctrl_readout_valid         (ctx_ctrl_readout_valid),
      .ctx_ctrl_readout_key           (ctx_ctrl_readout_key),
      .ctx_ctrl_readout_state         (ctx_ctrl_readout_state),
      .ctx_ctrl_readout_error         (ctx_ctrl_readout_error),
      .ingress_ctrl_admit_valid       (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port        (ingress_ctrl_admit_port),
      .realigner_ctrl_event_s48       (realigner_ctrl_event_s48),
      .lookup_ctrl_table_timeout_valid(lookup_ctrl_table_timeout_valid),
      .lookup_ctrl_stash_timeout_valid(lookup_ctrl_stash_timeout_valid),
      .lookup_ctrl_learn_valid        (lookup_ctrl_learn_valid),
      .lookup_ctrl_learn_port         (lookup_ctrl_learn_port),
      .lookup_ctrl_no_room_valid      (lookup_ctrl_no_room_valid),
      .lookup_ctrl_maint_result       (lookup_ctrl_maint_result),
      .timebase_epoch                 (timebase_epoch),
      .timebase_sweep_ptr             (timebase_sweep_ptr),
      .fb_ctrl_count                  (fb_ctrl_count)
  );

  // time base and sweep
  pmap_timebase u_timebase (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .pipe_en                         (egress_pipe_en[EN_CONTROL]),
      .timebase_epoch                  (timebase_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
      .lookup_timebase_copy_wr_addr    (lookup_timebase_copy_wr_addr),
      .lookup_timebase_copy_wr_data    (lookup_timebase_copy_wr_data),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
      .timebase_ingress_maint          (timebase_ingress_maint),
      .ingress_timebase_maint_ready    (ingress_timebase_maint_ready),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .timebase_init_done              (timebase_init_done)
  );

  // ingress slot scheduler and header splitter
  pmap_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .pipe_en                      (egress_pipe_en[EN_FRONT]),
      .init_done                    (timebase_init_done),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tkeep                 (s_axis_tkeep),
      .s_axis_tlast                 (s_axis_tlast),
      .s_axis_tuser                 (s_axis_tuser),
      .tod                          (tod),
      .ctrl_ingress_bank            (ctrl_bank_active),
      .ctrl_ingress_carrier_table   (ctrl_carrier_table),
      .ctrl_ingress_maint_valid     (ctrl_ingress_maint_valid),
      .ingress_ctrl_maint_ready     (ingress_ctrl_maint_ready),
      .ctrl_ingress_maint           (ctrl_ingress_maint),
      .timebase_ingress_maint_valid (timebase_ingress_maint_valid),
      .ingress_timebase_maint_ready (ingress_timebase_maint_ready),
      .timebase_ingress_maint       (timebase_ingress_maint),
      .ingress_parser_ctrl_s0       (ingress_parser_ctrl_s0),
      .ingress_parser_header_s0     (ingress_parser_header_s0),
      .ingress_parser_maint_s0      (ingress_parser_maint_s0),
      .ingress_hdrbuf_wr_en         (ingress_hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr       (ingress_hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data       (ingress_hdrbuf_wr_data),
      .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
      .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
      .ingress_pbuf_wr_data         (ingress_pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
      .ingress_ctrl_admit_valid     (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port      (ingress_ctrl_admit_port),
      .feedback_ingress_valid       (feedback_ingress_valid),
      .feedback_ingress_element     (feedback_ingress_element),
      .ingress_feedback_ready       (ingress_feedback_ready)
  );

  // programmable parser
  pmap_parser u_parser (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .pipe_en                 (egress_pipe_en[EN_FRONT]),
      .ingress_parser_ctrl_s0  (ingress_parser_ctrl_s0),
      .ingress_parser_header_s0(ingress_parser_header_s0),
      .ingress_parser_maint_s0 (ingress_parser_maint_s0),
      .ctrl_parser_table       (ctrl_parser_table),
      .parser_class_ctrl_s12   (parser_class_ctrl_s12),
      .parser_class_phv_s12    (parser_class_phv_s12),
      .parser_class_maint_s12  (parser_class_maint_s12),
      .parser_class_status_s12 (parser_class_status_s12)
  );

  // profile classifier
  pmap_classifier u_classifier (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .pipe_en                (egress_pipe_en[EN_MIDDLE]),
      .parser_class_ctrl_s12  (parser_class_ctrl_s12),
      .parser_class_phv_s12   (parser_class_phv_s12),
      .parser_class_maint_s12 (parser_class_maint_s12),
      .parser_class_status_s12(parser_class_status_s12),
      .ctrl_class_table       (ctrl_class_table),
      .class_lookup_ctrl_s15  (class_lookup_ctrl_s15),
      .class_lookup_phv_s15   (class_lookup_phv_s15),
      .class_lookup_maint_s15 (class_lookup_maint_s15),
      .class_lookup_key_s15   (class_lookup_key_s15)
  );

  // decompressor unpack, S13 to S15
  pmap_decompress_unpack u_decompress_unpack (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .pipe_en                 (egress_pipe_en[EN_MIDDLE]),
      .parser_class_ctrl_s12   (parser_class_ctrl_s12),
      .parser_class_phv_s12    (parser_class_phv_s12),
      .ctrl_format_table       (ctrl_format_table),
      .decomp_ctx_fields_s15   (decomp_ctx_fields_s15),
      .decomp_lookup_length_s15(decomp_lookup_length_s15)
  );

  // A decompression flow without a compressed header passes, and a malformed one is dropped,
  // before the lookup can write a key for it.
  always_comb begin
    decomp_lookup_ctrl_s15 = class_lookup_ctrl_s15;
    if (class_lookup_ctrl_s15.valid && (class_lookup_ctrl_s15.maint_op == MAINT_NONE) &&
        !class_lookup_ctrl_s15.drop && (class_lookup_ctrl_s15.mode == MODE_DECOMPRESS)) begin
      if (!decomp_ctx_fields_s15.valid) begin
        decomp_lookup_ctrl_s15.mode   = MODE_PASS;
        decomp_lookup_ctrl_s15.reason = REASON_PASS_PROFILE;
      end else if (decomp_ctx_fields_s15.format_error) begin
        decomp_lookup_ctrl_s15.drop   = 1'b1;
        decomp_lookup_ctrl_s15.reason = REASON_DROP_FORMAT;
      end
    end
  end

  // decompressor crc images, IR at S16 and base term at S21
  pmap_decompress_image u_decompress_image (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .pipe_en                        (egress_pipe_en[EN_MIDDLE]),
      .class_lookup_ctrl_s15          (decomp_lookup_ctrl_s15),
      .class_lookup_phv_s15           (class_lookup_phv_s15),
      .decomp_ctx_fields_s15          (decomp_ctx_fields_s15),
      .decompress_crc_ir_request_s16  (decompress_crc_ir_request_s16),
      .crc_decompress_ir_result_s19   (crc_decompress_ir_result_s19),
      .decomp_lookup_ir_fail_s19      (decomp_lookup_ir_fail_s19),
      .lookup_decomp_bank_s20         (lookup_decomp_bank_s20),
      .lookup_decomp_result_s20       (lookup_decomp_result_s20),
      .decompress_crc_base_request_s21(decompress_crc_base_request_s21)
  );

  // context lookup, S13 to S20
  pmap_lookup u_lookup (
      .clk                             (clk),
      .rst_n                           (rst_n_sync),
      .pipe_en                         (egress_pipe_en[EN_MIDDLE]),
      .parser_class_ctrl_s12           (parser_class_ctrl_s12),
      .parser_class_phv_s12            (parser_class_phv_s12),
      .parser_class_maint_s12          (parser_class_maint_s12),
      .class_lookup_ctrl_s15           (decomp_lookup_ctrl_s15),
      .class_lookup_phv_s15            (class_lookup_phv_s15),
      .class_lookup_maint_s15          (class_lookup_maint_s15),
      .decomp_lookup_length_s15        (decomp_lookup_length_s15),
      .compress_lookup_fit_s15         (compress_lookup_fit_s15),
      .crc_lookup_ir_fail_s19          (decomp_lookup_ir_fail_s19),
      .ctrl_profile_table              (ctrl_profile_table),
      .timebase_epoch                  (timebase_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
      .lookup_timebase_copy_wr_addr    (lookup_timebase_copy_wr_addr),
      .lookup_timebase_copy_wr_data    (lookup_timebase_copy_wr_data),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .lookup_ctx_ctrl_s20             (lookup_ctx_ctrl_s20),
      .lookup_ctx_phv_s20              (lookup_ctx_phv_s20),
      .lookup_ctx_maint_s20            (lookup_ctx_maint_s20),
      .lookup_ctx_result_s20           (lookup_ctx_result_s20),
      .lookup_decomp_bank_s20          (lookup_decomp_bank_s20),
      .lookup_decomp_result_s20        (lookup_decomp_result_s20),
      .lookup_ctrl_learn_valid         (lookup_ctrl_learn_valid),
      .lookup_ctrl_learn_port          (lookup_ctrl_learn_port),
      .lookup_ctrl_no_room_valid       (lookup_ctrl_no_room_valid),
      .lookup_ctrl_table_timeout_valid (lookup_ctrl_table_timeout_valid),
      .lookup_ctrl_stash_timeout_valid (lookup_ctrl_stash_timeout_valid),
      .lookup_ctrl_maint_result        (lookup_ctrl_maint_result),
      .lookup_ctrl_fb_count            (lookup_ctrl_fb_count)
  );

  // stateful context engine, S20 to S28
  pmap_ctx_engine u_ctx_engine (
      .clk                           (clk),
      .rst_n                         (rst_n_sync),
      .rst_n_sample                  (rst_n_sample),
      .pipe_en                       (egress_pipe_en[EN_MIDDLE]),
      .ctrl_profile_table            (ctrl_profile_table),
      .ctrl_format_table             (ctrl_format_table),
      .decomp_ctx_fields_s15         (decomp_ctx_fields_s15),
      .lookup_ctx_ctrl_s20           (lookup_ctx_ctrl_s20),
      .lookup_ctx_phv_s20            (lookup_ctx_phv_s20),
      .lookup_ctx_maint_s20          (lookup_ctx_maint_s20),
      .lookup_ctx_result_s20         (lookup_ctx_result_s20),
      .compress_ctx_prep_s23         (compress_ctx_prep_s23),
      .crc_decompress_base_result_s23(crc_decompress_base_result_s23),
      .ctx_crc_columns_request_s23   (ctx_crc_columns_request_s23),
      .crc_ctx_columns_result_s24    (crc_ctx_columns_result_s24),
      .ctx_compress_ctrl_s25         (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25          (ctx_compress_phv_s25),
      .ctx_compress_result_s25       (ctx_compress_result_s25),
      .ctx_decomp_ctrl_s25           (ctx_decomp_ctrl_s25),
      .ctx_decomp_phv_s25            (ctx_decomp_phv_s25),
      .ctx_decomp_result_s25         (ctx_decomp_result_s25),
      .ctx_decomp_fields_s25         (ctx_decomp_fields_s25),
      .ctx_decomp_key_s25            (ctx_decomp_key_s25),
      .ctx_ctrl_readout_valid        (ctx_ctrl_readout_valid),
      .ctx_ctrl_readout_key          (ctx_ctrl_readout_key),
      .ctx_ctrl_readout_state        (ctx_ctrl_readout_state),
      .ctx_ctrl_readout_error        (ctx_ctrl_readout_error),
      .ctx_feedback_valid            (ctx_feedback_valid),
      .ctx_feedback_element          (ctx_feedback_element),
      .ctx_ctrl_fb_count             (ctx_ctrl_fb_count)
  );

  // compress action unit, preparation S13 to S23 and packing S26 to S34
  pmap_compress u_compress (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .pipe_en                     (egress_pipe_en[EN_MIDDLE]),
      .ctrl_profile_table          (ctrl_profile_table),
      .ctrl_format_table           (ctrl_format_table),
      .ctrl_bank_active            (ctrl_bank_active),
      .ctrl_crc_generate_start     (ctrl_crc_generate_start),
      .parser_class_phv_s12        (parser_class_phv_s12),
      .class_lookup_ctrl_s15       (decomp_lookup_ctrl_s15),
      .class_lookup_phv_s15        (class_lookup_phv_s15),
      .compress_lookup_fit_s15     (compress_lookup_fit_s15),
      .compress_ctx_prep_s23       (compress_ctx_prep_s23),
      .ctx_compress_ctrl_s25       (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25        (ctx_compress_phv_s25),
      .ctx_compress_result_s25     (ctx_compress_result_s25),
      .compress_crc_out_request_s26(compress_crc_out_request_s26),
      .crc_compress_out_result_s29 (crc_compress_out_result_s29),
      .compress_action_ctrl_s34    (compress_action_ctrl_s34),
      .compress_action_phv_s34     (compress_action_phv_s34),
      .compress_action_edit_s34    (compress_action_edit_s34)
  );

  // decompressor header rebuild, S26 to S34
  pmap_decompress_rebuild u_decompress_rebuild (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .pipe_en               (egress_pipe_en[EN_MIDDLE]),
      .ctx_decomp_ctrl_s25   (ctx_decomp_ctrl_s25),
      .ctx_decomp_phv_s25    (ctx_decomp_phv_s25),
      .ctx_decomp_result_s25 (ctx_decomp_result_s25),
      .ctx_decomp_fields_s25 (ctx_decomp_fields_s25),
      .ctx_decomp_key_s25    (ctx_decomp_key_s25),
      .decomp_action_ctrl_s34(decomp_action_ctrl_s34),
      .decomp_action_phv_s34 (decomp_action_phv_s34),
      .decomp_action_edit_s34(decomp_action_edit_s34)
  );

  // action select: a decompression flow takes the rebuild, every other slot the packing
  assign action_decomp_select_s25 = ctx_decomp_ctrl_s25.valid &&
      (ctx_decomp_ctrl_s25.maint_op == MAINT_NONE) && (ctx_decomp_ctrl_s25.mode == MODE_DECOMPRESS);

  pmap_pipe_delay #(
      .STAGES(ACTION_SELECT_STAGES),
      .WIDTH (1)
  ) u_action_select (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .pipe_en  (egress_pipe_en[EN_MIDDLE]),
      .in_valid (ctx_decomp_ctrl_s25.valid),
      .in_data  (action_decomp_select_s25),
      .out_valid(action_select_valid_s34),
      .out_data (action_decomp_select_s34)
  );

  always_comb begin
    if (action_select_valid_s34 && action_decomp_select_s34) begin
      action_deparser_ctrl_s34 = decomp_action_ctrl_s34;
      action_deparser_phv_s34  = decomp_action_phv_s34;
      action_deparser_edit_s34 = decomp_action_edit_s34;
    end else begin
      action_deparser_ctrl_s34 = compress_action_ctrl_s34;
      action_deparser_phv_s34  = compress_action_phv_s34;
      action_deparser_edit_s34 = compress_action_edit_s34;
    end
  end

  // crc constants and lanes
  pmap_crc u_crc (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .pipe_en                        (egress_pipe_en[EN_MIDDLE]),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .decompress_crc_ir_request_s16  (decompress_crc_ir_request_s16),
      .crc_decompress_ir_result_s19   (crc_decompress_ir_result_s19),
      .decompress_crc_base_request_s21(decompress_crc_base_request_s21),
      .crc_decompress_base_result_s23 (crc_decompress_base_result_s23),
      .compress_crc_out_request_s26   (compress_crc_out_request_s26),
      .crc_compress_out_result_s29    (crc_compress_out_result_s29),
      .ctx_crc_columns_request_s23    (ctx_crc_columns_request_s23),
      .crc_ctx_columns_result_s24     (crc_ctx_columns_result_s24)
  );

  // deparser
  pmap_deparser u_deparser (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .pipe_en                   (egress_pipe_en[EN_BACK]),
      .ingress_hdrbuf_wr_en      (ingress_hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr    (ingress_hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data    (ingress_hdrbuf_wr_data),
      .action_deparser_ctrl_s34  (action_deparser_ctrl_s34),
      .action_deparser_phv_s34   (action_deparser_phv_s34),
      .action_deparser_edit_s34  (action_deparser_edit_s34),
      .deparser_realigner_req_s41(deparser_realigner_req_s41)
  );

  // payload realigner
  pmap_realigner u_realigner (
      .clk                          (clk),
      .rst_n                        (rst_n_sync),
      .pipe_en                      (egress_pipe_en[EN_BACK]),
      .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
      .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
      .ingress_pbuf_wr_data         (ingress_pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
      .deparser_realigner_req_s41   (deparser_realigner_req_s41),
      .realigner_egress_valid       (realigner_egress_valid),
      .realigner_egress_beat        (realigner_egress_beat),
      .realigner_egress_user        (realigner_egress_user),
      .realigner_release_valid_s48  (realigner_release_valid_s48),
      .realigner_release_port_s48   (realigner_release_port_s48),
      .realigner_release_tag_s48    (realigner_release_tag_s48),
      .realigner_release_drop_s48   (realigner_release_drop_s48),
      .realigner_ctrl_event_s48     (realigner_ctrl_event_s48)
  );

  // egress buffer and release
  pmap_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .realigner_egress_valid(realigner_egress_valid),
      .realigner_egress_beat (realigner_egress_beat),
      .realigner_egress_user (realigner_egress_user),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tkeep          (m_axis_tkeep),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .egress_pipe_en        (egress_pipe_en)
  );

  // feedback FIFOs
  pmap_feedback u_feedback (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .pipe_en                 (egress_pipe_en[EN_CONTROL]),
      .s_fb_axis_tvalid        (s_fb_axis_tvalid),
      .s_fb_axis_tready        (s_fb_axis_tready),
      .s_fb_axis_tdata         (s_fb_axis_tdata),
      .m_fb_axis_tvalid        (m_fb_axis_tvalid),
      .m_fb_axis_tready        (m_fb_axis_tready),
      .m_fb_axis_tdata         (m_fb_axis_tdata),
      .feedback_ingress_valid  (feedback_ingress_valid),
      .feedback_ingress_element(feedback_ingress_element),
      .ingress_feedback_ready  (ingress_feedback_ready),
      .ctx_feedback_valid      (ctx_feedback_valid),
      .ctx_feedback_element    (ctx_feedback_element),
      .feedback_ctrl_count     (feedback_ctrl_count)
  );

  // each global counter has one source unit
  assign fb_ctrl_count = feedback_ctrl_count | lookup_ctrl_fb_count | ctx_ctrl_fb_count;

  // observation points
  assign admit_valid_s0 = ingress_parser_ctrl_s0.valid && (ingress_parser_ctrl_s0.maint_op == MAINT_NONE);
  assign admit_port_s0 = ingress_parser_ctrl_s0.port;
  assign admit_tag_s0 = ingress_parser_ctrl_s0.tag;
  assign release_valid_s48 = realigner_release_valid_s48;
  assign release_port_s48 = realigner_release_port_s48;
  assign release_tag_s48 = realigner_release_tag_s48;
  assign release_drop_s48 = realigner_release_drop_s48;

endmodule
