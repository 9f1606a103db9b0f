module pmap_ctx_engine
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::ctx_comp_result_t;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                rst_n_sample,
    input  logic                                                pipe_en,
    input  profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table,
    input  format_raw_t                     [1:0][ FORMATS-1:0] ctrl_format_table,
    input  decomp_fields_t                                      decomp_ctx_fields_s15,
    input  pkt_ctrl_t                                           lookup_ctx_ctrl_s20,
    input  phv_t                                                lookup_ctx_phv_s20,
    // only the element in the low key bits of a feedback operation is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_t                                              lookup_ctx_maint_s20,
    /* verilator lint_on UNUSEDSIGNAL */
    // the engine reads the context, learned bit, readout error and key
    /* verilator lint_off UNUSEDSIGNAL */
    input  pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s20,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_comp_prep_t                                      compress_ctx_prep_s23,
    input  crc_result_t                                         crc_decompress_base_result_s23,
    output crc_columns_request_t                                ctx_crc_columns_request_s23,
    input  crc_columns_result_t                                 crc_ctx_columns_result_s24,
    output pkt_ctrl_t                                           ctx_compress_ctrl_s25,
    output phv_t                                                ctx_compress_phv_s25,
    output ctx_comp_result_t                                    ctx_compress_result_s25,
    output pkt_ctrl_t                                           ctx_decomp_ctrl_s25,
    output phv_t                                                ctx_decomp_phv_s25,
    output decomp_result_t                                      ctx_decomp_result_s25,
    output decomp_fields_t                                      ctx_decomp_fields_s25,
    output ctx_key_t                                            ctx_decomp_key_s25,
    output logic                                                ctx_ctrl_readout_valid,
    output ctx_key_t                                            ctx_ctrl_readout_key,
    output ctx_word_t                                           ctx_ctrl_readout_state,
    output logic                                                ctx_ctrl_readout_error,
    output logic                                                ctx_feedback_valid,
    output fb_element_t                                         ctx_feedback_element,
    output global_count_mask_t                                  ctx_ctrl_fb_count
);

  localparam int unsigned FIELDS_FIRST = 16;
  localparam int unsigned MATCH_DEPTH = CTX_FORWARD_DEPTH + 1;
  localparam int unsigned FORWARD_MEMORY = CTX_FORWARD_DEPTH;
  localparam int unsigned KEY_KIND_LSB = 21;
  localparam int unsigned KEY_IPV6_BIT = 23;
  localparam int unsigned KEY_CHECKSUM_BIT = 24;
  localparam int unsigned KEY_PROFILE_LSB = 16;
  localparam int unsigned KEY_MODE_LSB = 19;
  localparam int unsigned LENGTH_BYTES = 2;

  // s20: the operation as the engine sees it
  decomp_fields_t [CTX_WRITE_STAGE:FIELDS_FIRST] fields_stage;
  ctx_slot_t                                     slot_s20;

  always_comb begin
    slot_s20          = '0;
    slot_s20.ctx_id   = lookup_ctx_result_s20.ctx_id;
    slot_s20.learned  = lookup_ctx_result_s20.learned;
    slot_s20.comp_key = mode_e'(lookup_ctx_result_s20.key[KEY_MODE_LSB+:2]) == MODE_COMPRESS;
    slot_s20.bank     = lookup_ctx_ctrl_s20.bank;
    slot_s20.profile  = lookup_ctx_result_s20.key[KEY_PROFILE_LSB+:PROFILE_W];
    if (lookup_ctx_ctrl_s20.valid) begin
      case (lookup_ctx_ctrl_s20.maint_op)
        MAINT_NONE: begin
          if (!lookup_ctx_ctrl_s20.drop && lookup_ctx_result_s20.ctx_valid) begin
            if (lookup_ctx_ctrl_s20.mode == MODE_COMPRESS) begin
              slot_s20.op = CTX_OP_COMPRESS;
            end else if (lookup_ctx_ctrl_s20.mode == MODE_DECOMPRESS) begin
              case (fields_stage[CTX_FIRST_STAGE].packet_type)
                PACKET_IR:         slot_s20.op = CTX_OP_DECOMP_IR;
                PACKET_IR_DYN:     slot_s20.op = CTX_OP_DECOMP_DYN;
                PACKET_COMPRESSED: slot_s20.op = CTX_OP_DECOMP_COMP;
                PACKET_UNUSED:     slot_s20.op = CTX_OP_IDLE;
                default:           slot_s20.op = CTX_OP_IDLE;
              endcase
            end
          end
        end
        MAINT_INSERT: begin
          if (lookup_ctx_result_s20.ctx_valid) begin
            slot_s20.op = CTX_OP_INSERT;
          end
        end
        MAINT_READOUT:                  slot_s20.op = CTX_OP_READOUT;
        MAINT_FEEDBACK: begin
          if (lookup_ctx_result_s20.ctx_valid) begin
            slot_s20.op = CTX_OP_FEEDBACK;
          end
        end
        MAINT_DELETE, MAINT_INVALIDATE: slot_s20.op = CTX_OP_IDLE;
        default:                        slot_s20.op = CTX_OP_IDLE;
      endcase
    end
    slot_s20.learned = slot_s20.learned && (slot_s20.op == CTX_OP_COMPRESS);
    slot_s20.write = (slot_s20.op == CTX_OP_COMPRESS) || (slot_s20.op == CTX_OP_DECOMP_IR) ||
        (slot_s20.op == CTX_OP_DECOMP_DYN) || (slot_s20.op == CTX_OP_DECOMP_COMP) ||
        (slot_s20.op == CTX_OP_INSERT) || (slot_s20.op == CTX_OP_FEEDBACK);

    // A learned packet and a compression insert read the location for its tag alone.
    slot_s20.read = (slot_s20.op == CTX_OP_COMPRESS) || (slot_s20.op == CTX_OP_FEEDBACK) ||
        ((slot_s20.op == CTX_OP_INSERT) && slot_s20.comp_key) ||
        (slot_s20.op == CTX_OP_DECOMP_DYN) || (slot_s20.op == CTX_OP_DECOMP_COMP) ||
        ((slot_s20.op == CTX_OP_READOUT) && !lookup_ctx_result_s20.readout_error);
  end

  // stage registers
  // The lookup registers the S20 operation, so the first element of every stage array
  // is the lookup's own register and the slot there is decoded from it.
  ctx_slots_t                                     slot;
  ctx_slot_t    [  CTX_LAST_STAGE:CTX_READ_STAGE] slot_q;
  ctx_slot_t                                      slot_s24_next;
  pkt_ctrl_t    [CTX_WRITE_STAGE:CTX_FIRST_STAGE] ctrl_stage;
  pkt_ctrl_t    [ CTX_WRITE_STAGE:CTX_READ_STAGE] ctrl_q;
  pkt_ctrl_t                                      ctrl_s24_next;
  phv_t         [CTX_WRITE_STAGE:CTX_FIRST_STAGE] phv_stage;
  phv_t         [ CTX_WRITE_STAGE:CTX_READ_STAGE] phv_q;
  ctx_key_t     [CTX_WRITE_STAGE:CTX_FIRST_STAGE] key_stage;
  ctx_key_t     [ CTX_WRITE_STAGE:CTX_READ_STAGE] key_q;
  ctx_dynamic_t [CTX_LAST_STAGE-1:CTX_LOOP_STAGE] dynamic_after_stage;
  ctx_dynamic_t                                   dynamic_after_s23;
  fb_element_t  [  CTX_DATA_STAGE:CTX_READ_STAGE] element_stage;

  assign slot[CTX_FIRST_STAGE] = slot_s20;
  assign slot[CTX_LAST_STAGE:CTX_READ_STAGE] = slot_q;
  assign ctrl_stage[CTX_FIRST_STAGE] = lookup_ctx_ctrl_s20;
  assign ctrl_stage[CTX_WRITE_STAGE:CTX_READ_STAGE] = ctrl_q;
  assign phv_stage[CTX_FIRST_STAGE] = lookup_ctx_phv_s20;
  assign phv_stage[CTX_WRITE_STAGE:CTX_READ_STAGE] = phv_q;
  assign key_stage[CTX_FIRST_STAGE] = lookup_ctx_result_s20.key;
  assign key_stage[CTX_WRITE_STAGE:CTX_READ_STAGE] = key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      ctrl_q <= '0;
    end else if (pipe_en) begin
      slot_q[CTX_READ_STAGE]   <= slot[CTX_FIRST_STAGE];
      slot_q[CTX_READ_STAGE+1] <= slot[CTX_READ_STAGE];
      slot_q[CTX_DATA_STAGE]   <= slot[CTX_DATA_STAGE-1];
      slot_q[CTX_LOOP_STAGE]   <= slot_s24_next;
      for (int unsigned stage = CTX_WRITE_STAGE; stage <= CTX_LAST_STAGE; stage++) begin
        slot_q[stage] <= slot[stage-1];
      end
      ctrl_q[CTX_READ_STAGE]   <= ctrl_stage[CTX_FIRST_STAGE];
      ctrl_q[CTX_READ_STAGE+1] <= ctrl_stage[CTX_READ_STAGE];
      ctrl_q[CTX_DATA_STAGE]   <= ctrl_stage[CTX_DATA_STAGE-1];
      ctrl_q[CTX_LOOP_STAGE]   <= ctrl_s24_next;
      ctrl_q[CTX_WRITE_STAGE]  <= ctrl_stage[CTX_LOOP_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fields_stage[FIELDS_FIRST] <= decomp_ctx_fields_s15;
      for (int unsigned stage = FIELDS_FIRST + 1; stage <= CTX_WRITE_STAGE; stage++) begin
        fields_stage[stage] <= fields_stage[stage-1];
      end
      for (int unsigned stage = CTX_READ_STAGE; stage <= CTX_WRITE_STAGE; stage++) begin
        phv_q[stage] <= phv_stage[stage-1];
        key_q[stage] <= key_stage[stage-1];
      end
      element_stage[CTX_READ_STAGE] <= lookup_ctx_maint_s20.key[FB_W-1:0];
      for (int unsigned stage = CTX_READ_STAGE + 1; stage <= CTX_DATA_STAGE; stage++) begin
        element_stage[stage] <= element_stage[stage-1];
      end
      dynamic_after_stage[CTX_LOOP_STAGE] <= dynamic_after_s23;
      for (int unsigned stage = CTX_LOOP_STAGE + 1; stage < CTX_LAST_STAGE; stage++) begin
        dynamic_after_stage[stage] <= dynamic_after_stage[stage-1];
      end
    end
  end

  // s20: a format or IR-DYN that does not suit the context's key word
  logic [1:0] key_kind_s20;
  logic       key_ipv6_s20;
  logic       key_checksum_s20;
  logic       mismatch_s20;

  assign key_kind_s20 = key_stage[CTX_FIRST_STAGE][KEY_KIND_LSB+:2];
  assign key_ipv6_s20 = key_stage[CTX_FIRST_STAGE][KEY_IPV6_BIT];
  assign key_checksum_s20 = key_stage[CTX_FIRST_STAGE][KEY_CHECKSUM_BIT];

  always_comb begin
    mismatch_s20 = 1'b0;
    if (slot[CTX_FIRST_STAGE].op == CTX_OP_DECOMP_DYN) begin
      mismatch_s20 = (2'(fields_stage[CTX_FIRST_STAGE].dynamic.kind) != key_kind_s20) ||
          (fields_stage[CTX_FIRST_STAGE].dynamic.ipv6 != key_ipv6_s20) ||
          (fields_stage[CTX_FIRST_STAGE].dynamic.checksum_present != key_checksum_s20);
    end else if (slot[CTX_FIRST_STAGE].op == CTX_OP_DECOMP_COMP) begin
      mismatch_s20 = ((fields_stage[CTX_FIRST_STAGE].carries_ts ||
                       fields_stage[CTX_FIRST_STAGE].carries_marker) &&
                      (key_kind_s20 != KIND_RTP)) ||
          (fields_stage[CTX_FIRST_STAGE].carries_ip_id && key_ipv6_s20);
    end
  end

  // the drop waits for S23, where a malformed header takes precedence
  logic [CTX_DATA_STAGE:CTX_READ_STAGE] mismatch_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_stage <= '0;
    end else if (pipe_en) begin
      mismatch_stage <= {mismatch_stage[CTX_DATA_STAGE-1:CTX_READ_STAGE], mismatch_s20};
    end
  end

  // s21 to s23: state memory and stash, in pmap_ctx_engine_store below
  ctx_slot_t slot_s23;
  ctx_word_t word_s23;
  ctx_word_t word_s24;

  assign slot_s23 = slot[CTX_DATA_STAGE];

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      word_s24 <= word_s23;
    end
  end

  // s23: older writers of the same context still in flight, at S24 to S27
  logic [MATCH_DEPTH-1:0] match_s23;

  always_comb begin
    for (int unsigned depth = 0; depth < MATCH_DEPTH; depth++) begin
      match_s23[depth] = slot_s23.read && slot[CTX_DATA_STAGE+1+depth].write &&
          (slot[CTX_DATA_STAGE+1+depth].ctx_id == slot_s23.ctx_id);
    end
  end

  // s23: the dynamic fields of a decompression context, which only an IR, an IR-DYN that
  // passes or an insert changes; a compression packet outside its profile has no
  // preparation and takes no state
  decomp_fields_t fields_s23;
  logic           dyn_pass_s23;
  ctx_dynamic_t   dynamic_before_s23;
  logic           format_drop_s23;
  logic           prep_missing_s23;
  logic           refused_s23;

  assign fields_s23 = fields_stage[CTX_DATA_STAGE];

  always_comb begin
    dynamic_before_s23 = decomp_dynamic(word_s23);
    for (int unsigned depth = MATCH_DEPTH; depth > 0; depth--) begin
      if (match_s23[depth-1]) begin
        dynamic_before_s23 = dynamic_after_stage[CTX_LOOP_STAGE+depth-1];
      end
    end
    case (slot_s23.op)
      CTX_OP_DECOMP_IR: dynamic_after_s23 = sent_dynamic(fields_s23.dynamic);
      CTX_OP_DECOMP_DYN:
      dynamic_after_s23 = (dyn_pass_s23 && !mismatch_stage[CTX_DATA_STAGE]) ?
          sent_dynamic(fields_s23.dynamic) : dynamic_before_s23;
      CTX_OP_INSERT: dynamic_after_s23 = '0;
      CTX_OP_IDLE, CTX_OP_COMPRESS, CTX_OP_DECOMP_COMP, CTX_OP_READOUT, CTX_OP_FEEDBACK:
      dynamic_after_s23 = dynamic_before_s23;
      default: dynamic_after_s23 = dynamic_before_s23;
    endcase
    format_drop_s23 = (slot_s23.op == CTX_OP_DECOMP_COMP) && fields_s23.checksum_end_error &&
        key_stage[CTX_DATA_STAGE][KEY_CHECKSUM_BIT];
    prep_missing_s23 = (slot_s23.op == CTX_OP_COMPRESS) && !compress_ctx_prep_s23.valid;

    slot_s24_next = slot_s23;
    ctrl_s24_next = ctrl_stage[CTX_DATA_STAGE];
    if (prep_missing_s23) begin
      slot_s24_next.op    = CTX_OP_IDLE;
      slot_s24_next.read  = 1'b0;
      slot_s24_next.write = 1'b0;
    end
    if (format_drop_s23) begin
      slot_s24_next.op     = CTX_OP_IDLE;
      slot_s24_next.read   = 1'b0;
      slot_s24_next.write  = 1'b0;
      ctrl_s24_next.drop   = 1'b1;
      ctrl_s24_next.reason = REASON_DROP_FORMAT;
    end else if (mismatch_stage[CTX_DATA_STAGE]) begin
      ctrl_s24_next.drop   = 1'b1;
      ctrl_s24_next.reason = REASON_DROP_CTX_STATE;
    end
    refused_s23 = mismatch_stage[CTX_DATA_STAGE] && !format_drop_s23;
  end

  // s23: crc columns of the fields a compressed packet's candidates change
  always_comb begin
    crc_distance_t tail;
    ctx_crc_columns_request_s23 = '0;
    ctx_crc_columns_request_s23.valid = slot_s23.op == CTX_OP_DECOMP_COMP;
    ctx_crc_columns_request_s23.bank = slot_s23.bank;
    ctx_crc_columns_request_s23.select = crc_select_e'(fields_s23.crc_index);
    tail = crc_distance_t'(CRC_END_BYTES + (fields_s23.carries_length ? LENGTH_BYTES : 0));
    if (fields_s23.carries_ts) begin
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_TS_LOW]  = tail;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_TS_HIGH] = tail + 5'd2;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_DID]     = tail + 5'd4;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_DTS]     = tail + 5'd6;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_SN]      = tail + 5'd8;
    end else begin
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_DID] = tail;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_DTS] = tail + 5'd2;
      ctx_crc_columns_request_s23.distance[CTX_COLUMN_SN]  = tail + 5'd4;
    end
  end

  // s23: the context's part of a compressed packet's image, by the key's kind
  ctx_image_end_t image_end_s23;
  ctx_image_end_t image_end_s24;

  assign image_end_s23 = image_end(
      dynamic_before_s23,
      fields_s23.udp_checksum,
      decomp_kind_e'(key_stage[CTX_DATA_STAGE][KEY_KIND_LSB+:2])
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      image_end_s24 <= image_end_s23;
    end
  end

  // s24: newest older state among S26 to S28, else the memory word; the packet at
  // S25 is resolved inside each loop
  ctx_final_t [CTX_FORWARD_DEPTH-1:0] final_stage;
  logic       [  CTX_FORWARD_DEPTH:0] forward_s24;
  logic                               pred_same_s24;
  ctx_word_t                          base_word_s24;
  ctx_word_t                          base_word_s25;

  // one-hot: the newest of S26 to S28 at the next stage, or the memory word
  logic       [  CTX_FORWARD_DEPTH:0] forward_s23;

  always_comb begin
    logic newer;
    newer = 1'b0;
    for (int unsigned depth = 0; depth < CTX_FORWARD_DEPTH; depth++) begin
      forward_s23[depth] = match_s23[depth+1] && !newer;
      newer = newer || match_s23[depth+1];
    end
    forward_s23[FORWARD_MEMORY] = !newer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_s24   <= '0;
      pred_same_s24 <= 1'b0;
    end else if (pipe_en) begin
      pred_same_s24 <= match_s23[0];
      forward_s24   <= forward_s23;
    end
  end

  // The word select has its own copies of the forwarding select, each driving at most
  // FORWARD_LOADS bits, because the loops read it too.
  localparam int unsigned FORWARD_LOADS = 48;
  localparam int unsigned FORWARD_COPIES = (CTX_STATE_W + FORWARD_LOADS - 1) / FORWARD_LOADS;

  logic [FORWARD_COPIES-1:0][CTX_FORWARD_DEPTH:0] forward_copy_s24;

  for (genvar copy = 0; copy < FORWARD_COPIES; copy++) begin : g_forward
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_copy_s24[copy] <= (CTX_FORWARD_DEPTH + 1)'(1) << FORWARD_MEMORY;
      end else if (pipe_en) begin
        forward_copy_s24[copy] <= forward_s23;
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < CTX_STATE_W; index++) begin
      logic [CTX_FORWARD_DEPTH:0] option;
      for (int unsigned depth = 0; depth < CTX_FORWARD_DEPTH; depth++) begin
        option[depth] = final_stage[depth].word[index];
      end
      option[FORWARD_MEMORY] = word_s24[index];
      base_word_s24[index]   = |(option & forward_copy_s24[index/FORWARD_LOADS]);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      base_word_s25 <= base_word_s24;
    end
  end

  // loops; the found states and start flags are observed by the bound checker only
  ctx_final_t           comp_engine_final_s25;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_word_t            comp_engine_found_s25;
  logic                 comp_engine_start_s25;
  ctx_word_t            decomp_engine_found_s25;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_word_t            decomp_engine_final_s25;
  ctx_verdict_e         decomp_engine_verdict_s25;
  ctx_comp_packet_t     prep_comp_packet_s24;
  ctx_comp_typed_t      prep_comp_typed_s24;
  ctx_comp_body_t       prep_comp_body_s24;
  ctx_decomp_feedback_t decomp_engine_feedback_s25;

  pmap_ctx_engine_decomp u_decomp (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .rst_n_sample                  (rst_n_sample),
      .pipe_en                       (pipe_en),
      .engine_decomp_slot            (slot),
      .engine_decomp_slot_next_s23   (slot_s24_next),
      .engine_decomp_pred_same_s23   (match_s23[0]),
      .engine_decomp_pred_same_s24   (pred_same_s24),
      .engine_decomp_refused_s23     (refused_s23),
      .ctrl_profile_table            (ctrl_profile_table),
      .engine_decomp_fields_s23      (fields_s23),
      .engine_decomp_fields_s24      (fields_stage[CTX_LOOP_STAGE]),
      .engine_decomp_fields_s25      (fields_stage[CTX_WRITE_STAGE]),
      .crc_ctx_columns_result_s24    (crc_ctx_columns_result_s24),
      .engine_decomp_base_s24        (base_word_s24),
      .engine_decomp_image_end_s24   (image_end_s24),
      .crc_decompress_base_result_s23(crc_decompress_base_result_s23),
      .decomp_engine_dyn_pass_s23    (dyn_pass_s23),
      .decomp_engine_final_s25       (decomp_engine_final_s25),
      .decomp_engine_verdict_s25     (decomp_engine_verdict_s25),
      .ctx_decomp_result_s25         (ctx_decomp_result_s25),
      .decomp_engine_found_s25       (decomp_engine_found_s25),
      .decomp_engine_feedback_s25    (decomp_engine_feedback_s25)
  );

  pmap_ctx_engine_comp_prep u_comp_prep (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .engine_comp_slot       (slot),
      .ctrl_profile_table     (ctrl_profile_table),
      .ctrl_format_table      (ctrl_format_table),
      .compress_ctx_prep_s23  (compress_ctx_prep_s23),
      .engine_comp_time_s23   (ctrl_stage[CTX_DATA_STAGE].tod_sample[31:16]),
      .engine_comp_word_s23   (word_s23),
      .engine_comp_element_s23(element_stage[CTX_DATA_STAGE]),
      .prep_comp_packet_s24   (prep_comp_packet_s24),
      .prep_comp_typed_s24    (prep_comp_typed_s24),
      .prep_comp_body_s24     (prep_comp_body_s24)
  );

  pmap_ctx_engine_comp u_comp (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_n_sample             (rst_n_sample),
      .pipe_en                  (pipe_en),
      .engine_comp_slot         (slot),
      .engine_comp_slot_next_s23(slot_s24_next),
      .engine_comp_pred_same_s23(match_s23[0]),
      .engine_comp_forward_s23  (forward_s23),
      .engine_comp_final        (final_stage),
      .prep_comp_packet_s24     (prep_comp_packet_s24),
      .prep_comp_typed_s24      (prep_comp_typed_s24),
      .prep_comp_body_s24       (prep_comp_body_s24),
      .comp_engine_final_s25    (comp_engine_final_s25),
      .ctx_compress_result_s25  (ctx_compress_result_s25),
      .comp_engine_found_s25    (comp_engine_found_s25),
      .comp_engine_start_s25    (comp_engine_start_s25),
      .comp_engine_fb_count     (ctx_ctrl_fb_count)
  );

  // s25: final state, forwarded from S26 to S28
  // The loop select of the final state has one register copy per FINAL_LOADS bits, so the
  // write-stage operation does not fan out to the whole state. The copies hold the
  // complement, so no other register of the same select is merged into one of them. The
  // store forms its write data with selects of its own, so this final state drives only
  // the forwarding registers.
  localparam int unsigned FINAL_W = $bits(ctx_final_t);
  localparam int unsigned FINAL_LOADS = 48;
  localparam int unsigned FINAL_COPIES = (FINAL_W + FINAL_LOADS - 1) / FINAL_LOADS;

  ctx_final_select_t [FINAL_COPIES-1:0] final_select_n_s25;

  for (genvar copy = 0; copy < FINAL_COPIES; copy++) begin : g_final_select
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_select_n_s25[copy] <= '1;
      end else if (pipe_en) begin
        final_select_n_s25[copy] <= ~final_select(slot[CTX_LOOP_STAGE]);
      end
    end
  end

  ctx_final_t final_s25;
  ctx_final_t decomp_final_s25;

  always_comb begin
    decomp_final_s25      = '0;
    decomp_final_s25.word = decomp_engine_final_s25;
    for (int unsigned index = 0; index < FINAL_W; index++) begin
      final_s25[index] =
          (!final_select_n_s25[index/FINAL_LOADS].comp && comp_engine_final_s25[index]) ||
          (!final_select_n_s25[index/FINAL_LOADS].decomp && decomp_final_s25[index]);
    end
  end

  // the state written, observed by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_word_t final_word_s25;
  /* verilator lint_on UNUSEDSIGNAL */

  assign final_word_s25 = final_s25.word;

  pmap_ctx_engine_store u_store (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .rst_n_sample                 (rst_n_sample),
      .pipe_en                      (pipe_en),
      .engine_store_slot            (slot),
      .engine_store_comp_final_s25  (comp_engine_final_s25.word),
      .engine_store_decomp_final_s25(decomp_engine_final_s25),
      .store_engine_word_s23        (word_s23)
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      final_stage[0] <= final_s25;
      for (int unsigned depth = 1; depth < CTX_FORWARD_DEPTH; depth++) begin
        final_stage[depth] <= final_stage[depth-1];
      end
    end
  end

  // s25: readout of the state as every older packet left it, with one copy of its selects
  // per 64 bits of key or 32 bits of state
  localparam int unsigned READOUT_SLICE_W = 64;
  localparam int unsigned STATE_SLICE_W = 32;
  localparam int unsigned KEY_SLICES = CTX_KEY_WORDS * 32 / READOUT_SLICE_W;
  localparam int unsigned STATE_SLICES = CTX_STATE_W / STATE_SLICE_W;

  typedef struct packed {
    logic read;
    logic pred_same;
  } readout_select_t;

  logic            [  KEY_SLICES-1:0] readout_key_n_s25;
  readout_select_t [STATE_SLICES-1:0] readout_state_n_s25;

  for (genvar slice = 0; slice < KEY_SLICES; slice++) begin : g_readout_key
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        readout_key_n_s25[slice] <= 1'b1;
      end else if (pipe_en) begin
        readout_key_n_s25[slice] <= !slot[CTX_LOOP_STAGE].read;
      end
    end
  end

  for (genvar slice = 0; slice < STATE_SLICES; slice++) begin : g_readout_state
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        readout_state_n_s25[slice] <= '1;
      end else if (pipe_en) begin
        readout_state_n_s25[slice] <= ~readout_select_t'{
            read: slot[CTX_LOOP_STAGE].read,
            pred_same: pred_same_s24
        };
      end
    end
  end

  ctx_word_t resolved_word_s25;

  always_comb begin
    ctx_ctrl_readout_valid = pipe_en && (slot[CTX_WRITE_STAGE].op == CTX_OP_READOUT);
    ctx_ctrl_readout_error = !slot[CTX_WRITE_STAGE].read;
    for (int unsigned slice = 0; slice < KEY_SLICES; slice++) begin
      ctx_ctrl_readout_key[slice*READOUT_SLICE_W+:READOUT_SLICE_W] =
          {READOUT_SLICE_W{!readout_key_n_s25[slice]}} &
          key_stage[CTX_WRITE_STAGE][slice*READOUT_SLICE_W+:READOUT_SLICE_W];
    end
    for (int unsigned slice = 0; slice < STATE_SLICES; slice++) begin
      resolved_word_s25[slice*STATE_SLICE_W+:STATE_SLICE_W] =
          readout_state_n_s25[slice].pred_same ?
          base_word_s25[slice*STATE_SLICE_W+:STATE_SLICE_W] :
          final_stage[0].word[slice*STATE_SLICE_W+:STATE_SLICE_W];
      ctx_ctrl_readout_state[slice*STATE_SLICE_W+:STATE_SLICE_W] =
          {STATE_SLICE_W{!readout_state_n_s25[slice].read}} &
          resolved_word_s25[slice*STATE_SLICE_W+:STATE_SLICE_W];
    end
  end

  // s25: the decompressor's outcome on the packet's control
  logic decomp_op_s25;

  assign decomp_op_s25 = (slot[CTX_WRITE_STAGE].op == CTX_OP_DECOMP_IR) ||
      (slot[CTX_WRITE_STAGE].op == CTX_OP_DECOMP_DYN) || (slot[CTX_WRITE_STAGE].op == CTX_OP_DECOMP_COMP);

  always_comb begin
    ctx_decomp_ctrl_s25 = ctrl_stage[CTX_WRITE_STAGE];
    if (decomp_op_s25) begin
      ctx_decomp_ctrl_s25.format      = fields_stage[CTX_WRITE_STAGE].format;
      ctx_decomp_ctrl_s25.crc_outcome = verdict_outcome(decomp_engine_verdict_s25);
      if (decomp_engine_verdict_s25 == VERDICT_FAIL) begin
        ctx_decomp_ctrl_s25.drop   = 1'b1;
        ctx_decomp_ctrl_s25.reason = REASON_DROP_CRC;
      end else if (decomp_engine_verdict_s25 == VERDICT_KEEP) begin
        ctx_decomp_ctrl_s25.drop   = 1'b1;
        ctx_decomp_ctrl_s25.reason = REASON_DROP_CTX_STATE;
      end
    end
  end

  assign ctx_compress_ctrl_s25 = ctrl_stage[CTX_WRITE_STAGE];
  assign ctx_compress_phv_s25  = phv_stage[CTX_WRITE_STAGE];
  assign ctx_decomp_phv_s25    = phv_stage[CTX_WRITE_STAGE];
  assign ctx_decomp_fields_s25 = fields_stage[CTX_WRITE_STAGE];
  assign ctx_decomp_key_s25    = key_stage[CTX_WRITE_STAGE];

  // s24: profile the classifier chose, for a packet that found no context
  profile_raw_t classified_profile_s24;
  fb_mode_e     classified_mode_s25;

  assign classified_profile_s24 =
      ctrl_profile_table[ctrl_stage[CTX_LOOP_STAGE].bank][ctrl_stage[CTX_LOOP_STAGE].profile];

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      classified_mode_s25 <= profile_fields(classified_profile_s24).mode;
    end
  end

  // s25: the element of a decompression packet, registered and offered at S26
  logic        no_context_s25;
  logic        element_valid_s25;
  fb_element_t element_s25;
  logic        element_valid_s26;
  fb_element_t element_s26;

  assign no_context_s25 = ctrl_stage[CTX_WRITE_STAGE].valid &&
      (ctrl_stage[CTX_WRITE_STAGE].maint_op == MAINT_NONE) &&
      (ctrl_stage[CTX_WRITE_STAGE].mode == MODE_DECOMPRESS) && ctrl_stage[CTX_WRITE_STAGE].drop &&
      (ctrl_stage[CTX_WRITE_STAGE].reason == REASON_DROP_NO_CTX) &&
      ((fields_stage[CTX_WRITE_STAGE].packet_type == PACKET_IR_DYN) ||
       (fields_stage[CTX_WRITE_STAGE].packet_type == PACKET_COMPRESSED));

  always_comb begin
    element_s25             = '0;
    element_s25.cid         = fields_stage[CTX_WRITE_STAGE].cid;
    element_s25.carrier     = ctrl_stage[CTX_WRITE_STAGE].user.carrier;
    element_valid_s25       = decomp_engine_feedback_s25.valid;
    element_s25.kind        = decomp_engine_feedback_s25.kind;
    element_s25.mode        = decomp_engine_feedback_s25.mode;
    element_s25.incarnation = decomp_engine_feedback_s25.incarnation;
    element_s25.sn          = decomp_engine_feedback_s25.sn;
    if (no_context_s25) begin
      element_valid_s25 = classified_mode_s25 != FB_MODE_U;
      element_s25.kind  = FB_STATIC_NACK;
      element_s25.mode  = classified_mode_s25;
      element_s25.incarnation = '0;
      element_s25.sn    = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_valid_s26 <= 1'b0;
    end else if (pipe_en) begin
      element_valid_s26 <= element_valid_s25;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      element_s26 <= element_s25;
    end
  end

  assign ctx_feedback_valid = pipe_en && element_valid_s26;
  assign ctx_feedback_element = element_s26;

endmodule
