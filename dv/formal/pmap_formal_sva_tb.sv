module pmap_formal_sva_tb;
  import pmap_pkg::*;

  // unit outputs are read by the bound checkers, not here
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned CYCLES = 60_000;
  localparam int unsigned DELAY_WIDTH = 7;
  localparam int unsigned DELAYS = 4;
  localparam int unsigned DELAY_STAGES[DELAYS] = '{1, 4, 19, PIPE_DEPTH};
  localparam int unsigned TEST_CARRIERS = 4;
  localparam int unsigned MAX_FRAME_BEATS = 7;

  logic clk;
  logic rst_n;

  // random source
  longint unsigned random_state;
  longint unsigned seed_value;

  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'((next_random() >> 32) % longint'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int unsigned chunk = 0; chunk < DATA_W / 64; chunk++) begin
      data[chunk*64+:64] = next_random();
    end
    return data;
  endfunction

  // stimulus phases
  int unsigned                               enable_percent;
  int unsigned                               busy_percent;
  int unsigned                               ready_percent;
  logic                                      pipe_en;

  // pipeline delays
  logic        [DELAYS-1:0]                  delay_in_valid;
  logic        [DELAYS-1:0][DELAY_WIDTH-1:0] delay_in_data;
  logic        [DELAYS-1:0]                  delay_out_valid;
  logic        [DELAYS-1:0][DELAY_WIDTH-1:0] delay_out_data;
  int unsigned                               delay_releases;
  int unsigned                               resets;

  for (genvar index = 0; index < DELAYS; index++) begin : g_delay
    pmap_pipe_delay #(
        .STAGES(DELAY_STAGES[index]),
        .WIDTH (DELAY_WIDTH)
    ) u_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .pipe_en  (pipe_en),
        .in_valid (delay_in_valid[index]),
        .in_data  (delay_in_data[index]),
        .out_valid(delay_out_valid[index]),
        .out_data (delay_out_data[index])
    );
  end

  // egress
  logic           [         PORTS-1:0]             egress_arrive;
  beat_t          [         PORTS-1:0]             egress_beat;
  axis_user_out_t [         PORTS-1:0]             egress_user;
  logic           [         PORTS-1:0]             m_axis_tvalid;
  logic           [         PORTS-1:0]             m_axis_tready;
  logic           [         PORTS-1:0][DATA_W-1:0] m_axis_tdata;
  logic           [         PORTS-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic           [         PORTS-1:0]             m_axis_tlast;
  axis_user_out_t [         PORTS-1:0]             m_axis_tuser;
  logic           [PIPE_EN_COPIES-1:0]             egress_pipe_en;
  int unsigned                                     egress_handshakes;
  int unsigned                                     egress_frozen;

  pmap_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .realigner_egress_valid(egress_arrive),
      .realigner_egress_beat (egress_beat),
      .realigner_egress_user (egress_user),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tkeep          (m_axis_tkeep),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .egress_pipe_en        (egress_pipe_en)
  );

  // ingress
  logic                                     init_done;
  logic           [PORTS-1:0]               s_axis_tvalid;
  logic           [PORTS-1:0]               s_axis_tready;
  logic           [PORTS-1:0][  DATA_W-1:0] s_axis_tdata;
  logic           [PORTS-1:0][  KEEP_W-1:0] s_axis_tkeep;
  logic           [PORTS-1:0]               s_axis_tlast;
  axis_user_in_t  [PORTS-1:0]               s_axis_tuser;
  logic           [TOD_W-1:0]               tod;
  logic                                     bank;
  carrier_entry_t [      1:0][CARRIERS-1:0] carrier_table;
  logic                                     ctrl_maint_valid;
  logic                                     ctrl_maint_ready;
  maint_t                                   ctrl_maint;
  logic                                     timebase_maint_valid;
  logic                                     timebase_maint_ready;
  maint_t                                   timebase_maint;
  logic                                     feedback_valid;
  logic                                     feedback_ready;
  fb_element_t                              feedback_element;
  pkt_ctrl_t                                ingress_ctrl_s0;
  logic           [HDR_W-1:0]               ingress_header_s0;
  maint_t                                   ingress_maint_s0;
  logic                                     hdrbuf_wr_en;
  tag_t                                     hdrbuf_wr_addr;
  logic           [HDR_W-1:0]               hdrbuf_wr_data;
  logic           [PORTS-1:0]               pbuf_wr_en;
  pbuf_addr_t     [PORTS-1:0]               pbuf_wr_addr;
  beat_t          [PORTS-1:0]               pbuf_wr_data;
  pbuf_addr_t     [PORTS-1:0]               pbuf_rd_ptr;
  logic                                     admit_valid;
  logic                                     admit_port;
  int unsigned                              ingress_admissions;
  int unsigned                              ingress_maint_entries;
  int unsigned                              ingress_feedback_entries;

  pmap_ingress u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pipe_en                      (pipe_en),
      .init_done                    (init_done),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tkeep                 (s_axis_tkeep),
      .s_axis_tlast                 (s_axis_tlast),
      .s_axis_tuser                 (s_axis_tuser),
      .tod                          (tod),
      .ctrl_ingress_bank            (bank),
      .ctrl_ingress_carrier_table   (carrier_table),
      .ctrl_ingress_maint_valid     (ctrl_maint_valid),
      .ingress_ctrl_maint_ready     (ctrl_maint_ready),
      .ctrl_ingress_maint           (ctrl_maint),
      .timebase_ingress_maint_valid (timebase_maint_valid),
      .ingress_timebase_maint_ready (timebase_maint_ready),
      .timebase_ingress_maint       (timebase_maint),
      .feedback_ingress_valid       (feedback_valid),
      .feedback_ingress_element     (feedback_element),
      .ingress_feedback_ready       (feedback_ready),
      .ingress_parser_ctrl_s0       (ingress_ctrl_s0),
      .ingress_parser_header_s0     (ingress_header_s0),
      .ingress_parser_maint_s0      (ingress_maint_s0),
      .ingress_hdrbuf_wr_en         (hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr       (hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data       (hdrbuf_wr_data),
      .ingress_pbuf_wr_en           (pbuf_wr_en),
      .ingress_pbuf_wr_addr         (pbuf_wr_addr),
      .ingress_pbuf_wr_data         (pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(pbuf_rd_ptr),
      .ingress_ctrl_admit_valid     (admit_valid),
      .ingress_ctrl_admit_port      (admit_port)
  );

  // time base, feeding its invalidates to the ingress maintenance slots
  epoch_t                       epoch;
  logic        [LOCATION_W-1:0] sweep_ptr;
  logic                         stash_visit_valid;
  logic        [   STASH_W-1:0] stash_visit_index;
  logic                         copy_wr_en;
  logic        [LOCATION_W-1:0] copy_wr_addr;
  logic        [     EPOCH_W:0] copy_wr_data;
  logic                         visit_valid;
  logic        [LOCATION_W-1:0] visit_location;
  logic        [     EPOCH_W:0] visit_entry;
  logic                         invalidate_valid;
  maint_t                       invalidate;
  logic                         invalidate_ready;
  logic                         clear_valid;
  logic        [  BUCKET_W-1:0] clear_bucket;
  logic                         timebase_init_done;
  int unsigned                  timebase_passes;
  int unsigned                  invalidates_taken;

  pmap_timebase u_timebase (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .timebase_epoch                  (epoch),
      .timebase_sweep_ptr              (sweep_ptr),
      .timebase_stash_visit_valid      (stash_visit_valid),
      .timebase_stash_visit_index      (stash_visit_index),
      .lookup_timebase_copy_wr_en      (copy_wr_en),
      .lookup_timebase_copy_wr_addr    (copy_wr_addr),
      .lookup_timebase_copy_wr_data    ({(WAYS * WAY_WORD_COPIES) {copy_wr_data}}),
      .timebase_lookup_visit_valid     (visit_valid),
      .timebase_lookup_visit_location  (visit_location),
      .timebase_lookup_visit_entry     (visit_entry),
      .lookup_timebase_invalidate_valid(invalidate_valid),
      .lookup_timebase_invalidate      (invalidate),
      .timebase_lookup_invalidate_ready(invalidate_ready),
      .timebase_ingress_maint_valid    (timebase_maint_valid),
      .timebase_ingress_maint          (timebase_maint),
      .ingress_timebase_maint_ready    (timebase_maint_ready),
      .timebase_lookup_clear_valid     (clear_valid),
      .timebase_lookup_clear_bucket    (clear_bucket),
      .timebase_init_done              (timebase_init_done)
  );

  assign init_done = timebase_init_done;

  // context engine on four table locations and one stash entry
  localparam int unsigned ENGINE_CONTEXTS = 5;
  localparam int unsigned ENGINE_CONTEXTS_W = ENGINE_CONTEXTS;
  localparam int unsigned PREP_DELAY = pmap_ctx_pkg::CTX_DATA_STAGE - pmap_ctx_pkg::CTX_FIRST_STAGE + 1;

  pmap_pkg::profile_raw_t [1:0][PROFILES-1:0] ctx_profile_table;
  pmap_pkg::format_raw_t [1:0][FORMATS-1:0] ctx_format_table;
  pmap_decompress_pkg::decomp_fields_t ctx_fields_s15;
  pkt_ctrl_t ctx_ctrl_s19;
  phv_t ctx_phv_s19;
  pmap_lookup_pkg::lookup_result_t ctx_lookup_s19;
  pkt_ctrl_t ctx_ctrl_s20;
  phv_t ctx_phv_s20;
  maint_t ctx_maint_s19;
  maint_t ctx_maint_s20;
  global_count_mask_t ctx_fb_count;
  logic [ENGINE_CONTEXTS_W-1:0] ctx_comp_known;
  int unsigned ctx_elements;
  pmap_lookup_pkg::lookup_result_t ctx_lookup_s20;
  pmap_compress_pkg::ctx_comp_prep_t ctx_prep_s23;
  pmap_crc_pkg::crc_result_t ctx_base_s23;
  pmap_crc_pkg::crc_columns_request_t ctx_columns_request_s23;
  pmap_crc_pkg::crc_columns_result_t ctx_columns_s24;
  pkt_ctrl_t ctx_compress_ctrl_s25;
  phv_t ctx_compress_phv_s25;
  pmap_compress_pkg::ctx_comp_result_t ctx_compress_result_s25;
  pkt_ctrl_t ctx_decomp_ctrl_s25;
  phv_t ctx_decomp_phv_s25;
  pmap_decompress_pkg::decomp_result_t ctx_decomp_result_s25;
  pmap_decompress_pkg::decomp_fields_t ctx_decomp_fields_s25;
  pmap_ctx_pkg::ctx_key_t ctx_decomp_key_s25;
  logic ctx_readout_valid;
  pmap_ctx_pkg::ctx_key_t ctx_readout_key;
  pmap_ctx_pkg::ctx_word_t ctx_readout_state;
  logic ctx_readout_error;
  logic [ENGINE_CONTEXTS-1:0] ctx_known;
  logic [PREP_DELAY-1:0] ctx_learning_q;
  pmap_compress_pkg::ctx_comp_prep_t ctx_prep_template[ENGINE_CONTEXTS];
  int unsigned ctx_index_q[PREP_DELAY];
  int unsigned ctx_compressed;
  int unsigned ctx_rebuilds;
  int unsigned ctx_readouts;
  int unsigned ctx_comp_readouts;

  // the lookup's S20 output registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_ctrl_s20   <= '0;
      ctx_lookup_s20 <= '0;
      ctx_maint_s20  <= '0;
    end else if (pipe_en) begin
      ctx_ctrl_s20   <= ctx_ctrl_s19;
      ctx_lookup_s20 <= ctx_lookup_s19;
      ctx_maint_s20  <= ctx_maint_s19;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      ctx_phv_s20 <= ctx_phv_s19;
    end
  end

  // the reset as the top's reset wrapper samples it for the state writes
  logic rst_n_sample;

  always @(posedge clk) rst_n_sample <= rst_n;

  pmap_ctx_engine u_ctx_engine (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .rst_n_sample                  (rst_n_sample),
      .pipe_en                       (pipe_en),
      .ctrl_profile_table            (ctx_profile_table),
      .ctrl_format_table             (ctx_format_table),
      .decomp_ctx_fields_s15         (ctx_fields_s15),
      .lookup_ctx_ctrl_s20           (ctx_ctrl_s20),
      .lookup_ctx_phv_s20            (ctx_phv_s20),
      .lookup_ctx_maint_s20          (ctx_maint_s20),
      .lookup_ctx_result_s20         (ctx_lookup_s20),
      .compress_ctx_prep_s23         (ctx_prep_s23),
      .crc_decompress_base_result_s23(ctx_base_s23),
      .ctx_crc_columns_request_s23   (ctx_columns_request_s23),
      .crc_ctx_columns_result_s24    (ctx_columns_s24),
      .ctx_compress_ctrl_s25         (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25          (ctx_compress_phv_s25),
      .ctx_compress_result_s25       (ctx_compress_result_s25),
      .ctx_decomp_ctrl_s25           (ctx_decomp_ctrl_s25),
      .ctx_decomp_phv_s25            (ctx_decomp_phv_s25),
      .ctx_decomp_result_s25         (ctx_decomp_result_s25),
      .ctx_decomp_fields_s25         (ctx_decomp_fields_s25),
      .ctx_decomp_key_s25            (ctx_decomp_key_s25),
      .ctx_ctrl_readout_valid        (ctx_readout_valid),
      .ctx_ctrl_readout_key          (ctx_readout_key),
      .ctx_ctrl_readout_state        (ctx_readout_state),
      .ctx_ctrl_readout_error        (ctx_readout_error),
      .ctx_ctrl_fb_count             (ctx_fb_count)
  );

  function automatic ctx_id_t engine_ctx_id(input int unsigned index);
    ctx_id_t ctx_id;
    ctx_id = '0;
    if (index == ENGINE_CONTEXTS - 1) begin
      ctx_id[pmap_ctx_pkg::CTX_STASH_FLAG_BIT] = 1'b1;
    end else begin
      ctx_id[LOCATION_W-1:0] = LOCATION_W'(index);
    end
    return ctx_id;
  endfunction

  // A compression packet that did not learn its entry goes only to a context learned or
  // inserted since reset and not used for decompression since, as the lookup guarantees, and
  // a learning packet always has a preparation.
  int unsigned ctx_index;
  logic        ctx_packet;

  assign ctx_index = ctx_lookup_s19.ctx_id[pmap_ctx_pkg::CTX_STASH_FLAG_BIT] ? ENGINE_CONTEXTS - 1 :
      32'(ctx_lookup_s19.ctx_id[LOCATION_W-1:0]);
  assign ctx_packet = ctx_ctrl_s19.valid && (ctx_ctrl_s19.maint_op == MAINT_NONE) &&
      !ctx_ctrl_s19.drop && ctx_lookup_s19.ctx_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_known      <= '0;
      ctx_comp_known <= '0;
      ctx_learning_q <= '0;
    end else if (pipe_en) begin
      if ((ctx_packet && (ctx_ctrl_s19.mode == MODE_COMPRESS) && ctx_lookup_s19.learned) ||
          (ctx_ctrl_s19.valid && (ctx_ctrl_s19.maint_op == MAINT_INSERT) &&
           ctx_lookup_s19.ctx_valid && (ctx_lookup_s19.key[20:19] == 2'(MODE_COMPRESS)))) begin
        ctx_comp_known[ctx_index] <= 1'b1;
      end else if ((ctx_packet && (ctx_ctrl_s19.mode == MODE_DECOMPRESS)) ||
                   (ctx_ctrl_s19.valid && (ctx_ctrl_s19.maint_op == MAINT_INSERT) &&
                    ctx_lookup_s19.ctx_valid)) begin
        ctx_comp_known[ctx_index] <= 1'b0;
      end
      if ((ctx_packet && (ctx_ctrl_s19.mode == MODE_COMPRESS) && ctx_lookup_s19.learned) ||
          (ctx_ctrl_s19.valid && (ctx_ctrl_s19.maint_op == MAINT_INSERT) &&
           ctx_lookup_s19.ctx_valid)) begin
        ctx_known[ctx_index] <= 1'b1;
      end else if (ctx_packet && (ctx_ctrl_s19.mode == MODE_DECOMPRESS)) begin
        ctx_known[ctx_index] <= 1'b0;
      end
      ctx_index_q[0] <= ctx_index;
      for (int unsigned stage = 1; stage < PREP_DELAY; stage++) begin
        ctx_index_q[stage] <= ctx_index_q[stage-1];
      end
      ctx_learning_q <= {
        ctx_learning_q[PREP_DELAY-2:0],
        ctx_packet && (ctx_ctrl_s19.mode == MODE_COMPRESS) && ctx_lookup_s19.learned
      };
    end
  end

  task automatic drive_context();
    int unsigned index;

    index = random_below(ENGINE_CONTEXTS);
    ctx_ctrl_s19 = pkt_ctrl_t'({8{next_random()}});
    ctx_ctrl_s19.valid = rst_n && chance(busy_percent);
    ctx_ctrl_s19.drop = chance(5);
    ctx_ctrl_s19.maint_op = chance(80) ? MAINT_NONE : maint_op_e'(1 + random_below(5));
    ctx_ctrl_s19.mode = chance(50) ? MODE_COMPRESS : chance(90) ? MODE_DECOMPRESS : MODE_PASS;
    ctx_phv_s19 = phv_t'({16{next_random()}});
    ctx_lookup_s19 = pmap_lookup_pkg::lookup_result_t'({16{next_random()}});
    ctx_lookup_s19.ctx_id = engine_ctx_id(index);
    ctx_lookup_s19.ctx_valid = chance(95);
    ctx_lookup_s19.readout_error = chance(10);
    ctx_lookup_s19.key[22:21] = 2'(random_below(3));
    ctx_lookup_s19.learned = !ctx_known[index] || chance(10);

    // The lookup applies an element only to a compression entry. Small tags often match,
    // and a sequence number near the pending one can confirm.
    ctx_maint_s19 = maint_t'({16{next_random()}});
    if (ctx_ctrl_s19.maint_op == MAINT_FEEDBACK) begin
      fb_element_t element;
      element = fb_element_t'(ctx_maint_s19.key[FB_W-1:0]);
      element.incarnation = 4'(random_below(4));
      element.kind = fb_kind_e'(random_below(3));
      element.mode = fb_mode_e'(random_below(3));
      if (chance(70)) begin
        element.sn = u_ctx_engine.u_pmap_ctx_engine_comp_formal_checker.held_q[index].pending +
            16'(random_below(3));
      end
      ctx_maint_s19.key[FB_W-1:0] = element;
      ctx_lookup_s19.ctx_valid = ctx_lookup_s19.ctx_valid && ctx_comp_known[index];
    end

    ctx_fields_s15 = pmap_decompress_pkg::decomp_fields_t'({16{next_random()}});
    ctx_fields_s15.packet_type = chance(25) ? pmap_decompress_pkg::PACKET_IR :
        chance(20) ? pmap_decompress_pkg::PACKET_IR_DYN :
        chance(95) ? pmap_decompress_pkg::PACKET_COMPRESSED : pmap_decompress_pkg::PACKET_UNUSED;
    ctx_fields_s15.k_sn = 5'(1 + random_below(16));
    ctx_fields_s15.k_ts = chance(30) ? 6'd0 : chance(80) ? 6'(1 + random_below(16)) : 6'd32;
    ctx_fields_s15.carries_ts = ctx_fields_s15.k_ts != '0;
    ctx_fields_s15.checksum_end_error = chance(5);
    ctx_fields_s15.dynamic.kind = pmap_decompress_pkg::decomp_kind_e'(random_below(3));
    ctx_fields_s15.crc_index = chance(60) ? pmap_decompress_pkg::CRC_INDEX_3 :
        pmap_decompress_pkg::decomp_crc_index_e'(random_below(4));

    // A flow keeps its fields, with rare dynamic changes, so its context can reach the full
    // state and send compressed packets.
    if (chance(3)) begin
      ctx_prep_template[ctx_index_q[PREP_DELAY-1]].dynamic.tos = 8'(next_random());
    end
    ctx_prep_s23 = ctx_prep_template[ctx_index_q[PREP_DELAY-1]];
    ctx_prep_s23.valid = ctx_learning_q[PREP_DELAY-1] || chance(95);
    ctx_prep_s23.growth_ir = chance(5);
    ctx_prep_s23.growth_ir_dyn = chance(5);
    ctx_prep_s23.growth_format = chance(5) ? pmap_compress_pkg::format_set_t'(next_random()) : '0;
    ctx_base_s23 = pmap_crc_pkg::crc_result_t'({next_random(), next_random()});
    for (int unsigned word = 0; word <= $bits(ctx_columns_s24) / 64; word++) begin
      ctx_columns_s24 = {ctx_columns_s24[$bits(ctx_columns_s24)-65:0], next_random()};
    end

  endtask

  // LSB round trip: windows, a value near them and a reference inside the range
  logic                                          lsb_master;
  logic                                          lsb_block_used;
  logic        [                           15:0] lsb_sn_current_low;
  logic        [                           15:0] lsb_sn_current_high;
  logic        [                           15:0] lsb_sn_previous_low;
  logic        [                           15:0] lsb_sn_previous_high;
  logic        [                           31:0] lsb_ts_current_low;
  logic        [                           31:0] lsb_ts_current_high;
  logic        [                           31:0] lsb_ts_previous_low;
  logic        [                           31:0] lsb_ts_previous_high;
  logic        [                           15:0] lsb_sn_value;
  logic        [                           31:0] lsb_ts_value;
  logic        [                           15:0] lsb_ip_id;
  logic        [                           15:0] lsb_sn_reference;
  logic        [                           31:0] lsb_ts_reference;
  logic        [    pmap_format_pkg::K_SN_W-1:0] lsb_k_sn;
  logic        [pmap_format_pkg::OFFSET_P_W-1:0] lsb_p_sn;
  logic        [    pmap_format_pkg::K_TS_W-1:0] lsb_k_ts;
  logic        [pmap_format_pkg::OFFSET_P_W-1:0] lsb_p_ts;
  logic                                          lsb_carries_ip_id;
  int unsigned                                   lsb_checked;
  int unsigned                                   lsb_wide_jumps;
  int unsigned                                   lsb_long_moves;
  bit                                            ts_jumps;

  pmap_lsb_roundtrip_checker u_lsb (
      .clk             (clk),
      .rst_n           (rst_n),
      .master          (lsb_master),
      .block_used      (lsb_block_used),
      .sn_current_low  (lsb_sn_current_low),
      .sn_current_high (lsb_sn_current_high),
      .sn_previous_low (lsb_sn_previous_low),
      .sn_previous_high(lsb_sn_previous_high),
      .ts_current_low  (lsb_ts_current_low),
      .ts_current_high (lsb_ts_current_high),
      .ts_previous_low (lsb_ts_previous_low),
      .ts_previous_high(lsb_ts_previous_high),
      .sn_value        (lsb_sn_value),
      .ts_value        (lsb_ts_value),
      .ip_id           (lsb_ip_id),
      .sn_reference    (lsb_sn_reference),
      .ts_reference    (lsb_ts_reference),
      .k_sn            (lsb_k_sn),
      .p_sn            (lsb_p_sn),
      .k_ts            (lsb_k_ts),
      .p_ts            (lsb_p_ts),
      .carries_ip_id   (lsb_carries_ip_id)
  );

  // A stream moves in small steps, so the two blocks of a field hold nearby values. A jump
  // of the timestamp by a multiple of 2^16 keeps its low half and must never fit a narrow
  // width.
  function automatic logic [31:0] near(input logic [31:0] base, input int unsigned spread);
    return base + 32'(random_below(2 * spread + 1)) - 32'(spread);
  endfunction

  // Without +ts_jumps the timestamp spread is capped, so the value, the reference and the
  // window ends stay within 4 x 8,000 (below 2^15) of each other, and a value below the interval
  // of a 16-bit field is moved up into it. The +ts_jumps runs add both kinds of move.
  localparam int unsigned TS_STEADY_SPREAD = 8_000;
  localparam int unsigned TS_WIDE_FIELD = 16;

  function automatic logic [31:0] offset_of(input logic [pmap_format_pkg::OFFSET_P_W-1:0] p);
    return 32'(signed'(p));
  endfunction

  function automatic logic [31:0] ts_distance(input logic [31:0] a, input logic [31:0] b);
    return (a - b < 32'h8000_0000) ? a - b : b - a;
  endfunction

  task automatic drive_lsb();
    logic [31:0] sn_base;
    logic [31:0] ts_base;
    int unsigned spread;
    int unsigned ts_spread;
    logic [31:0] ts_low;
    logic [31:0] ts_floor;

    spread = chance(50) ? 8 : chance(80) ? 200 : 20_000;
    ts_spread = (ts_jumps || (spread < TS_STEADY_SPREAD)) ? spread : TS_STEADY_SPREAD;
    lsb_master = chance(30);
    lsb_block_used = chance(70);
    sn_base = chance(30) ? 32'h0000_fff0 + 32'(random_below(32)) : 32'(next_random());
    ts_base = chance(30) ? 32'hffff_fff0 + 32'(random_below(32)) : 32'(next_random());
    lsb_sn_previous_low = 16'(near(sn_base, spread));
    lsb_sn_previous_high = lsb_sn_previous_low + 16'(random_below(spread + 1));
    lsb_sn_current_low = 16'(near(sn_base, spread));
    lsb_sn_current_high = lsb_sn_current_low + 16'(random_below(spread + 1));
    lsb_ts_previous_low = near(ts_base, ts_spread);
    lsb_ts_previous_high = lsb_ts_previous_low + 32'(random_below(ts_spread + 1));
    lsb_ts_current_low = near(ts_base, ts_spread);
    lsb_ts_current_high = lsb_ts_current_low + 32'(random_below(ts_spread + 1));

    lsb_sn_value = 16'(near(sn_base, 2 * spread));
    lsb_ts_value = near(ts_base, 2 * ts_spread);
    if (ts_jumps && chance(10)) begin
      lsb_ts_value += {16'(1 + random_below(chance(50) ? 1 : 65_535)), 16'd0};
    end
    lsb_ip_id = 16'(next_random());

    // the reference of a packet in one of the blocks
    if (lsb_block_used && chance(50)) begin
      lsb_sn_reference = lsb_sn_current_low +
          16'(random_below(32'(lsb_sn_current_high - lsb_sn_current_low) + 1));
      lsb_ts_reference = lsb_ts_current_low +
          32'(random_below(lsb_ts_current_high - lsb_ts_current_low + 1));
    end else begin
      lsb_sn_reference = lsb_sn_previous_low +
          16'(random_below(32'(lsb_sn_previous_high - lsb_sn_previous_low) + 1));
      lsb_ts_reference = lsb_ts_previous_low +
          32'(random_below(lsb_ts_previous_high - lsb_ts_previous_low + 1));
    end

    lsb_k_sn = 5'(1 + random_below(16));
    lsb_k_ts = lsb_master ? '0 : chance(30) ? '0 : chance(80) ? 6'(1 + random_below(16)) : 6'd32;
    lsb_p_sn = chance(50) ? '1 : 8'(next_random());
    lsb_p_ts = chance(50) ? '0 : 8'(next_random());
    lsb_carries_ip_id = chance(50);

    if (!ts_jumps && (32'(lsb_k_ts) == TS_WIDE_FIELD)) begin
      ts_low = lsb_ts_previous_low;
      if (lsb_block_used && (lsb_ts_current_low - lsb_ts_previous_low >= 32'h8000_0000)) begin
        ts_low = lsb_ts_current_low;
      end
      ts_floor = ts_low - offset_of(lsb_p_ts);
      if (lsb_ts_value - ts_floor >= 32'h8000_0000) begin
        lsb_ts_value = ts_floor + (ts_floor - lsb_ts_value);
      end
    end
  endtask

  // ingress sources: frames of 1 to MAX_FRAME_BEATS beats, held until taken
  int unsigned             frame_beats_left [PORTS];
  logic        [PORTS-1:0] ingress_taken_q;
  logic                    ctrl_taken_q;
  logic                    feedback_taken_q;
  pbuf_addr_t  [PORTS-1:0] pbuf_written_q;
  pbuf_addr_t  [PORTS-1:0] pbuf_readable_q;

  task automatic next_ingress_beat(input int unsigned port);
    int unsigned last_bytes;
    if (frame_beats_left[port] == 0) begin
      frame_beats_left[port] = 1 + random_below(chance(50) ? 3 : MAX_FRAME_BEATS);
      s_axis_tuser[port].carrier = CARRIER_W'(random_below(TEST_CARRIERS));
      s_axis_tuser[port].direction = 1'(random_below(2));
      s_axis_tuser[port].tod = next_random();
    end
    s_axis_tdata[port] = random_data();
    s_axis_tlast[port] = (frame_beats_left[port] == 1);
    last_bytes = 1 + random_below(BEAT_BYTES);
    s_axis_tkeep[port] = s_axis_tlast[port] ? KEEP_W'((65'(1) << last_bytes) - 1) : '1;
    frame_beats_left[port]--;
  endtask

  // handshakes seen by the sources
  always @(posedge clk) begin
    ingress_taken_q <= s_axis_tvalid & s_axis_tready;
    ctrl_taken_q <= ctrl_maint_valid && ctrl_maint_ready;
    feedback_taken_q <= feedback_valid && feedback_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbuf_written_q  <= '0;
      pbuf_readable_q <= '0;
    end else begin
      pbuf_readable_q <= pbuf_written_q;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (pbuf_wr_en[port]) begin
          pbuf_written_q[port] <= pbuf_wr_addr[port] + 1'b1;
        end
      end
    end
  end

  // timestamp moves that 16-bit windows cannot judge, among the cases the checker judges
  logic        lsb_judged;
  logic [31:0] lsb_ts_offset;
  logic [31:0] lsb_ts_distance;
  logic        lsb_long_move;

  assign lsb_judged = u_lsb.check && u_lsb.format_valid && u_lsb.sn_in_range &&
      u_lsb.ts_in_range && !u_lsb.case_s24.master;
  assign lsb_ts_offset = offset_of(u_lsb.case_s24.p_ts);
  assign lsb_ts_distance = ts_distance(u_lsb.case_s24.ts_value, u_lsb.case_s24.ts_reference);
  assign lsb_long_move = lsb_judged && ((lsb_ts_distance >= 32'h0000_8000) ||
      ((32'(u_lsb.case_s24.k_ts) == TS_WIDE_FIELD) &&
       (u_lsb.case_s24.ts_value - u_lsb.ts_low + lsb_ts_offset >= 32'h8000_0000)));

  // The checker stops at the posedge, so a case that breaks one of its properties is described
  // here half a cycle ahead of it.
  always @(negedge clk) begin
    if (!u_lsb.rule_agrees || (u_lsb.checked && !u_lsb.returned)) begin
      $display(
          "formal-sva lsb case: TS %h reference %h range %h to %h k_ts %0d offset %0d long move %0d",
          u_lsb.case_s24.ts_value, u_lsb.case_s24.ts_reference, u_lsb.ts_low, u_lsb.ts_high,
          u_lsb.case_s24.k_ts, $signed(lsb_ts_offset), lsb_long_move);
    end
  end

  // stimulus reach
  always @(posedge clk) begin
    delay_releases <= delay_releases + 32'($countones(delay_out_valid & {DELAYS{pipe_en}}));
    egress_handshakes <= egress_handshakes + 32'($countones(m_axis_tvalid & m_axis_tready));
    egress_frozen <= egress_frozen + 32'(!egress_pipe_en[0]);
    ingress_admissions <= ingress_admissions + 32'(admit_valid);
    ingress_maint_entries <= ingress_maint_entries +
        32'(pipe_en && ingress_ctrl_s0.valid && (ingress_ctrl_s0.maint_op != MAINT_NONE));
    ingress_feedback_entries <= ingress_feedback_entries +
        32'(pipe_en && ingress_ctrl_s0.valid && (ingress_ctrl_s0.maint_op == MAINT_FEEDBACK));
    timebase_passes <= timebase_passes + 32'(pipe_en && timebase_init_done &&
                                             (sweep_ptr == LOCATION_W'(TABLE_LOCATIONS - 1)));
    invalidates_taken <= invalidates_taken + 32'(timebase_maint_valid && timebase_maint_ready);
    ctx_compressed <= ctx_compressed + 32'(pipe_en && ctx_compress_result_s25.valid &&
        (ctx_compress_result_s25.packet_type == pmap_compress_pkg::COMP_TYPE_COMPRESSED));
    ctx_rebuilds <= ctx_rebuilds + 32'(pipe_en && ctx_decomp_result_s25.rebuild &&
                                       (ctx_decomp_ctrl_s25.crc_outcome != CRC_PASS));
    ctx_readouts <= ctx_readouts + 32'(ctx_readout_valid && !ctx_readout_error);
    ctx_elements <= ctx_elements + 32'(pipe_en &&
        u_ctx_engine.u_pmap_ctx_engine_comp_formal_checker.op_s25.feedback &&
        u_ctx_engine.u_pmap_ctx_engine_comp_formal_checker.found_known &&
        u_ctx_engine.u_pmap_ctx_engine_comp_formal_checker.found_tag_known);
    ctx_comp_readouts <= ctx_comp_readouts + 32'(ctx_readout_valid && !ctx_readout_error &&
        u_ctx_engine.u_pmap_ctx_engine_comp_formal_checker.found_known);
    lsb_checked <= lsb_checked + 32'(u_lsb.checked);
    lsb_wide_jumps <= lsb_wide_jumps + 32'(u_lsb.check && u_lsb.format_valid &&
        !u_lsb.case_s24.master && (u_lsb.case_s24.k_ts != 6'd32) &&
        (u_lsb.case_s24.ts_value[31:16] != u_lsb.case_s24.ts_reference[31:16]));
    lsb_long_moves <= lsb_long_moves + 32'(lsb_long_move);
  end

  // drive everything away from the rising edge
  task automatic drive();
    pipe_en = chance(enable_percent);
    tod = next_random();

    for (int unsigned index = 0; index < DELAYS; index++) begin
      delay_in_valid[index] = chance(busy_percent);
      delay_in_data[index]  = DELAY_WIDTH'(next_random());
    end

    // egress beats only in enabled cycles
    for (int unsigned port = 0; port < PORTS; port++) begin
      egress_arrive[port] = rst_n && egress_pipe_en[0] && chance(busy_percent);
      egress_beat[port].data = random_data();
      egress_beat[port].keep = KEEP_W'(next_random());
      egress_beat[port].last = 1'(next_random());
      egress_user[port] = axis_user_out_t'({next_random(), next_random()});
      m_axis_tready[port] = chance(ready_percent);
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      if (!rst_n) begin
        s_axis_tvalid[port] = 1'b0;
        frame_beats_left[port] = 0;
      end else if (s_axis_tvalid[port] && !ingress_taken_q[port]) begin
        // held until the handshake
      end else if (chance(busy_percent)) begin
        s_axis_tvalid[port] = 1'b1;
        next_ingress_beat(port);
      end else begin
        s_axis_tvalid[port] = 1'b0;
      end

      // the reader frees beats written at least a cycle ago
      if (!rst_n) begin
        pbuf_rd_ptr[port] = '0;
      end else if ((pbuf_rd_ptr[port] != pbuf_readable_q[port]) && chance(ready_percent)) begin
        pbuf_rd_ptr[port] = pbuf_rd_ptr[port] + 1'b1;
      end
    end

    if (!rst_n || ctrl_taken_q) begin
      ctrl_maint_valid = 1'b0;
    end
    if (!ctrl_maint_valid && chance(busy_percent / 8)) begin
      ctrl_maint_valid = 1'b1;
      ctrl_maint.op = maint_op_e'(1 + random_below(4));
      ctrl_maint.ctx_id = ctx_id_t'(next_random());
      ctrl_maint.key = {8{next_random()}};
    end

    // feedback elements, held until taken like a fifo head
    if (!rst_n || feedback_taken_q) begin
      feedback_valid = 1'b0;
    end
    if (!feedback_valid && chance(busy_percent / 4)) begin
      feedback_valid   = 1'b1;
      feedback_element = fb_element_t'(next_random());
    end

    invalidate_valid = chance(busy_percent / 4);
    invalidate.op = MAINT_INVALIDATE;
    invalidate.ctx_id = ctx_id_t'(next_random());
    invalidate.key = {8{next_random()}};

    copy_wr_en = timebase_init_done && chance(busy_percent);
    copy_wr_addr = LOCATION_W'(next_random());
    copy_wr_data = (EPOCH_W + 1)'(next_random());

    if (chance(1)) begin
      bank = !bank;
    end

    drive_context();
    drive_lsb();
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  always #1 clk = !clk;

  initial begin
    int unsigned reset_at;
    int unsigned reset_length;

    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    ts_jumps = $test$plusargs("ts_jumps");
    random_state = seed_value ^ 64'h9e37_79b9_7f4a_7c15;

    clk = 1'b0;
    rst_n = 1'b0;
    bank = 1'b0;
    s_axis_tvalid = '0;
    ctrl_maint_valid = 1'b0;
    ctrl_maint = '0;
    feedback_valid = 1'b0;
    feedback_element = '0;
    pbuf_rd_ptr = '0;
    delay_releases = 0;
    egress_handshakes = 0;
    egress_frozen = 0;
    ingress_admissions = 0;
    ingress_maint_entries = 0;
    ingress_feedback_entries = 0;
    timebase_passes = 0;
    invalidates_taken = 0;
    ctx_compressed = 0;
    ctx_rebuilds = 0;
    ctx_readouts = 0;
    ctx_comp_readouts = 0;
    ctx_elements = 0;
    lsb_checked = 0;
    lsb_wide_jumps = 0;
    lsb_long_moves = 0;
    resets = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      frame_beats_left[port] = 0;
      s_axis_tdata[port] = '0;
      s_axis_tkeep[port] = '1;
      s_axis_tlast[port] = 1'b0;
      s_axis_tuser[port] = '0;
    end
    for (int unsigned table_bank = 0; table_bank < 2; table_bank++) begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        carrier_table[table_bank][carrier] = carrier_entry_t'(next_random());
        carrier_table[table_bank][carrier].reserved = '0;
      end
    end
    // tables hold still between commits, and every format suits an IP-only flow
    for (int unsigned table_bank = 0; table_bank < 2; table_bank++) begin
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        ctx_profile_table[table_bank][profile] = pmap_pkg::profile_raw_t'({4{next_random()}});
        ctx_profile_table[table_bank][profile][12:8] = 5'(1 + random_below(4));
        ctx_profile_table[table_bank][profile][47:32] = 16'(random_below(6));
        ctx_profile_table[table_bank][profile][63:48] = (profile == PROFILES - 1) ? 16'h4000 : '0;
        // both banks refresh alike, so no commit changes a live context's interval
        if (table_bank == 1) begin
          ctx_profile_table[1][profile][63:32] = ctx_profile_table[0][profile][63:32];
        end
        ctx_profile_table[table_bank][profile][159:144] = '1;
        ctx_profile_table[table_bank][profile][164:160] = '0;
      end
      for (int unsigned format = 0; format < FORMATS; format++) begin
        ctx_format_table[table_bank][format] = pmap_pkg::format_raw_t'({2{next_random()}});
        ctx_format_table[table_bank][format][1:0] = 2'd0;
        ctx_format_table[table_bank][format][5] = 1'b0;
        ctx_format_table[table_bank][format][12:8] = 5'(4 + random_below(13));
        ctx_format_table[table_bank][format][21:16] = 6'd0;
      end
    end
    for (int unsigned index = 0; index < ENGINE_CONTEXTS; index++) begin
      ctx_prep_template[index] = pmap_compress_pkg::ctx_comp_prep_t'({8{next_random()}});
      ctx_prep_template[index].kind = pmap_compress_pkg::COMP_KIND_IP;
      ctx_prep_template[index].ipv6 = 1'b1;
      ctx_prep_template[index].marker = 1'b0;
      ctx_prep_template[index].lengths_inferable = 1'b1;
      ctx_prep_template[index].format_eligible = '1;
      ctx_prep_template[index].format_offsets = '1;
    end
    for (int unsigned stage = 0; stage < PREP_DELAY; stage++) begin
      ctx_index_q[stage] = 0;
    end
    enable_percent = 90;
    busy_percent = 60;
    ready_percent = 80;
    reset_at = 5_000 + random_below(20_000);
    reset_length = 1 + random_below(3);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 3) begin
        rst_n = 1'b1;
      end
      if (cycle == reset_at) begin
        resets++;
      end
      if ((cycle >= reset_at) && (cycle < reset_at + reset_length)) begin
        rst_n = 1'b0;
      end else if (cycle == reset_at + reset_length) begin
        rst_n = 1'b1;
        reset_at += 7_000 + random_below(20_000);
        reset_length = 1 + random_below(3);
      end
      if ((cycle % 2_000) == 0) begin
        enable_percent = 50 + random_below(51);
        busy_percent   = 10 + random_below(91);
        ready_percent  = 20 + random_below(81);
      end
      drive();
    end

    if ((delay_releases == 0) || (egress_handshakes == 0) || (egress_frozen == 0) ||
        (ingress_admissions == 0) || (ingress_maint_entries == 0) || (ingress_feedback_entries == 0) ||
        (timebase_passes == 0) ||
        (invalidates_taken == 0) || (ctx_compressed == 0) || (ctx_rebuilds == 0) ||
        (ctx_readouts == 0) || (ctx_comp_readouts == 0) || (ctx_elements == 0) ||
        (lsb_checked == 0) ||
        (lsb_wide_jumps == 0) || (ts_jumps && (lsb_long_moves == 0)) || (resets == 0)) begin
      $display(
          "FAIL formal-sva stash=%0d seed=%0d ts_jumps=%0d stimulus did not reach every property: releases=%0d handshakes=%0d frozen=%0d admissions=%0d maint=%0d elements=%0d passes=%0d invalidates=%0d compressed=%0d repairs=%0d readouts=%0d comp_readouts=%0d lsb=%0d lsb_jumps=%0d lsb_long=%0d resets=%0d",
          STASH_DEPTH, seed_value, ts_jumps, delay_releases, egress_handshakes, egress_frozen,
          ingress_admissions, ingress_maint_entries, ingress_feedback_entries, timebase_passes,
          invalidates_taken, ctx_compressed, ctx_rebuilds, ctx_readouts, ctx_comp_readouts,
          lsb_checked, lsb_wide_jumps, lsb_long_moves, resets);
      $fatal(1, "formal-sva stimulus incomplete");
    end
    if (!ts_jumps && (lsb_long_moves != 0)) begin
      $display("FAIL formal-sva stash=%0d seed=%0d %0d timestamp moves beyond 16-bit windows drawn",
               STASH_DEPTH, seed_value, lsb_long_moves);
      $fatal(1, "formal-sva stimulus out of range");
    end
    $display(
        "PASS formal-sva stash=%0d seed=%0d ts_jumps=%0d cycles=%0d releases=%0d handshakes=%0d frozen=%0d admissions=%0d maint=%0d elements=%0d passes=%0d invalidates=%0d compressed=%0d repairs=%0d readouts=%0d comp_readouts=%0d lsb=%0d lsb_jumps=%0d lsb_long=%0d resets=%0d engine_elements=%0d",
        STASH_DEPTH, seed_value, ts_jumps, CYCLES, delay_releases, egress_handshakes,
        egress_frozen, ingress_admissions, ingress_maint_entries, ingress_feedback_entries,
        timebase_passes, invalidates_taken, ctx_compressed, ctx_rebuilds, ctx_readouts,
        ctx_comp_readouts, lsb_checked, lsb_wide_jumps, lsb_long_moves, resets, ctx_elements);
    $finish;
  end

endmodule
