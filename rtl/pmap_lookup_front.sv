module pmap_lookup_front
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      pipe_en,
    input  pkt_ctrl_t                                 parser_class_ctrl_s12,
    input  phv_t                                      parser_class_phv_s12,
    // the operation and context id of a maintenance slot are read at S15
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_t                                    parser_class_maint_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pkt_ctrl_t                                 class_lookup_ctrl_s15,
    input  phv_t                                      class_lookup_phv_s15,
    input  maint_t                                    class_lookup_maint_s15,
    input  profile_raw_t          [1:0][PROFILES-1:0] ctrl_profile_table,
    input  lookup_decomp_length_t                     decomp_lookup_length_s15,
    input  logic                                      compress_lookup_fit_s15,
    output lookup_item_t                              front_item_s15,
    output lookup_item_t                              front_item_s16,
    output lookup_item_t                              front_item_s17,
    output lookup_item_t                              front_item_s18,
    output lookup_item_t                              front_item_s19,
    output pkt_ctrl_t                                 front_ctrl_s19,
    output phv_t                                      front_phv_s19,
    output maint_t                                    front_maint_s19
);

  localparam int unsigned STASH_FLAG_BIT = CTX_ID_W - 1;

  // fields of a packet's key, before its class is known
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_word_t packet_fields(input pkt_ctrl_t ctrl, input phv_t phv);
    lookup_word_t word;
    word          = '0;
    word.carrier  = ctrl.user.carrier;
    word.protocol = phv.ip.protocol;
    word.src_port = phv.udp.src_port;
    word.dst_port = phv.udp.dst_port;
    word.ssrc     = phv.rtp.ssrc;
    if (phv.ip.version6) begin
      word.src_addr   = phv.ip.src_addr;
      word.dst_addr   = phv.ip.dst_addr;
      word.flow_label = phv.ip.flow_label;
    end else begin
      word.src_addr[IPV4_ADDR_W-1:0] = phv.ip.src_addr[IPV4_ADDR_W-1:0];
      word.dst_addr[IPV4_ADDR_W-1:0] = phv.ip.dst_addr[IPV4_ADDR_W-1:0];
    end
    if (phv.comp_valid) begin
      word.cid = {phv.comp[8*COMP_CID_HIGH_BYTE+:CID_W-8], comp_byte(phv.comp, COMP_CID_LOW_BYTE)};
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_key_operation(input maint_op_e op);
    return (op == MAINT_INSERT) || (op == MAINT_DELETE);
  endfunction

  // S12 fields for the hash
  lookup_word_t source_s12;

  always_comb begin
    if (parser_class_ctrl_s12.valid && is_key_operation(parser_class_ctrl_s12.maint_op)) begin
      source_s12 = word_from_sw(parser_class_maint_s12.key);
    end else begin
      source_s12 = packet_fields(parser_class_ctrl_s12, parser_class_phv_s12);
    end
  end

  // S15 operation and class
  lookup_profile_t       packet_profile_s15;
  lookup_word_t          fields_s15;
  lookup_word_t          maint_word_s15;
  timeout_t              maint_timeout_s15;
  logic            [1:0] comp_type_s15;
  logic            [2:0] comp_ir_class_s15;
  logic                  lookup_packet_s15;
  lookup_op_e            op_s15;
  lookup_word_t          class_word_s15;
  lookup_class_t         key_class_s15;

  assign packet_profile_s15 = profile_fields(
      ctrl_profile_table[class_lookup_ctrl_s15.bank][class_lookup_ctrl_s15.profile]
  );
  assign fields_s15 = packet_fields(class_lookup_ctrl_s15, class_lookup_phv_s15);
  assign maint_word_s15 = word_from_sw(class_lookup_maint_s15.key);
  assign maint_timeout_s15 = profile_timeout(
      ctrl_profile_table[class_lookup_ctrl_s15.bank][maint_word_s15.profile]
  );
  assign comp_type_s15 = class_lookup_phv_s15.comp[8*COMP_TYPE_BYTE+6+:2];
  assign comp_ir_class_s15 = class_lookup_phv_s15.comp[8*COMP_IR_KIND_BYTE+5+:3];
  assign lookup_packet_s15 = class_lookup_ctrl_s15.valid &&
      (class_lookup_ctrl_s15.maint_op == MAINT_NONE) && !class_lookup_ctrl_s15.drop;

  always_comb begin
    op_s15 = OP_NONE;
    if (lookup_packet_s15) begin
      // a packet that does not fit its profile passes before the lookup and learns nothing
      if (class_lookup_ctrl_s15.mode == MODE_COMPRESS) begin
        op_s15 = compress_lookup_fit_s15 ? OP_COMPRESS : OP_NONE;
      end else if ((class_lookup_ctrl_s15.mode == MODE_DECOMPRESS) &&
                   class_lookup_phv_s15.comp_valid &&
                   (comp_type_s15 != COMP_TYPE_UNUSED)) begin
        op_s15 = (comp_type_s15 == COMP_TYPE_IR) ? OP_DECOMP_IR : OP_DECOMP_OTHER;
      end
    end else if (class_lookup_ctrl_s15.valid) begin
      case (class_lookup_ctrl_s15.maint_op)
        MAINT_INSERT:     op_s15 = OP_INSERT;
        MAINT_DELETE:     op_s15 = OP_DELETE;
        MAINT_READOUT:    op_s15 = OP_READOUT;
        MAINT_FEEDBACK:   op_s15 = OP_READOUT;
        MAINT_INVALIDATE: op_s15 = OP_INVALIDATE;
        MAINT_NONE:       op_s15 = OP_NONE;
        default:          op_s15 = OP_NONE;
      endcase
    end
  end

  always_comb begin
    class_word_s15 = '0;
    case (op_s15)
      OP_COMPRESS: begin
        class_word_s15.mode    = MODE_COMPRESS;
        class_word_s15.profile = class_lookup_ctrl_s15.profile;
        class_word_s15.kind    = packet_profile_s15.kind;
        class_word_s15.ipv6    = packet_profile_s15.ipv6;
      end
      OP_DECOMP_IR, OP_DECOMP_OTHER: begin
        class_word_s15.mode = MODE_DECOMPRESS;
      end
      OP_NONE, OP_INSERT, OP_DELETE, OP_READOUT, OP_INVALIDATE: begin
        class_word_s15.mode    = maint_word_s15.mode;
        class_word_s15.profile = maint_word_s15.profile;
        class_word_s15.kind    = maint_word_s15.kind;
        class_word_s15.ipv6    = maint_word_s15.ipv6;
      end
      default: begin
      end
    endcase
    key_class_s15 = class_of(class_word_s15.mode, class_word_s15.kind, class_word_s15.ipv6);
  end

  way_buckets_t hash_bucket_s15;

  pmap_lookup_hash u_hash (
      .clk                      (clk),
      .pipe_en                  (pipe_en),
      .front_hash_source_s12    (source_s12),
      .front_hash_class_word_s15(class_word_s15),
      .front_hash_key_class_s15 (key_class_s15),
      .hash_front_bucket_s15    (hash_bucket_s15)
  );

  // S15 probe word, target and limits
  int unsigned ctx_entry_s15;
  /* verilator lint_off UNUSEDSIGNAL */
  fb_element_t element_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  logic feedback_s15;
  lookup_item_t item_s15;
  lookup_word_t ir_word_s15;
  logic [7:0] packet_header_length_s15;
  logic [7:0] ir_header_length_s15;
  packet_len_t packet_length_s15;

  always_comb begin
    ir_word_s15                  = fields_s15;
    ir_word_s15.mode             = MODE_DECOMPRESS;
    ir_word_s15.profile          = class_lookup_ctrl_s15.profile;
    ir_word_s15.kind             = comp_ir_class_s15[2:1];
    ir_word_s15.ipv6             = comp_ir_class_s15[0];
    ir_word_s15.checksum_present = decomp_lookup_length_s15.checksum_present;
    if ((ir_word_s15.kind != KIND_UDP) && (ir_word_s15.kind != KIND_RTP)) begin
      ir_word_s15.src_port = '0;
      ir_word_s15.dst_port = '0;
    end
    if (ir_word_s15.kind != KIND_RTP) begin
      ir_word_s15.ssrc = '0;
    end
    if (!ir_word_s15.ipv6) begin
      ir_word_s15.flow_label = '0;
    end
  end

  assign ctx_entry_s15 = 32'(class_lookup_maint_s15.ctx_id[STASH_FLAG_BIT-1:0]);
  assign element_s15 = class_lookup_maint_s15.key[FB_W-1:0];
  assign feedback_s15 = (class_lookup_ctrl_s15.maint_op == MAINT_FEEDBACK);
  assign packet_header_length_s15 = 8'(class_lookup_phv_s15.header_length) -
      8'(class_lookup_phv_s15.ip_offset);
  assign ir_header_length_s15 = rebuilt_header_length(ir_word_s15.kind, ir_word_s15.ipv6);
  assign packet_length_s15 = class_lookup_phv_s15.ip.version6 ?
      packet_len_t'(IPV6_HEADER_BYTES) + packet_len_t'(class_lookup_phv_s15.ip.length) :
      packet_len_t'(class_lookup_phv_s15.ip.length);

  always_comb begin
    item_s15               = '0;
    item_s15.op            = op_s15;
    item_s15.port          = class_lookup_ctrl_s15.port;
    item_s15.bank          = class_lookup_ctrl_s15.bank;
    item_s15.key_class     = key_class_s15;
    item_s15.bucket        = hash_bucket_s15;
    item_s15.timeout       = packet_profile_s15.timeout;
    item_s15.length_pass   = 1'b1;
    item_s15.decomp_length = decomp_lookup_length_s15;

    case (op_s15)
      OP_COMPRESS: begin
        item_s15.probe = fields_s15;
        item_s15.probe.profile = class_word_s15.profile;
        item_s15.probe.mode = class_word_s15.mode;
        item_s15.probe.kind = class_word_s15.kind;
        item_s15.probe.ipv6 = class_word_s15.ipv6;
        item_s15.probe = match_view(item_s15.probe, key_class_s15);
        item_s15.length_pass = length_fits(
          packet_profile_s15.max_header,
          packet_profile_s15.max_packet,
          packet_header_length_s15,
          packet_length_s15
        );
      end
      OP_DECOMP_IR: begin
        item_s15.probe = ir_word_s15;
        item_s15.length_pass = length_fits(
          packet_profile_s15.max_header,
          packet_profile_s15.max_packet,
          ir_header_length_s15,
          packet_length_s15
        );
      end
      OP_DECOMP_OTHER: begin
        item_s15.probe.mode    = MODE_DECOMPRESS;
        item_s15.probe.carrier = fields_s15.carrier;
        item_s15.probe.cid     = fields_s15.cid;
      end
      OP_INSERT, OP_DELETE: begin
        item_s15.probe        = maint_word_s15;
        item_s15.probe.valid  = 1'b0;
        item_s15.probe.expiry = '0;
        item_s15.timeout      = maint_timeout_s15;
      end
      OP_READOUT, OP_INVALIDATE: begin
        item_s15.probe.valid = maint_word_s15.valid;
        item_s15.probe.expiry = maint_word_s15.expiry;
        item_s15.target.stash = class_lookup_maint_s15.ctx_id[STASH_FLAG_BIT];
        item_s15.target.way = class_lookup_maint_s15.ctx_id[LOCATION_W-1-:WAY_W];
        item_s15.target.bucket = class_lookup_maint_s15.ctx_id[BUCKET_W-1:0];
        item_s15.target.index = class_lookup_maint_s15.ctx_id[STASH_W-1:0];
        if (item_s15.target.stash) begin
          item_s15.target_error = (ctx_entry_s15 >= STASH_DEPTH);
        end else begin
          item_s15.target_error = (ctx_entry_s15 >= TABLE_LOCATIONS);
        end
        // a feedback element is a readout that may hand its context to the engine
        if (feedback_s15) begin
          item_s15.feedback     = 1'b1;
          item_s15.target_error = item_s15.target_error || element_s15.cid_high;
        end
        for (int unsigned way = 0; way < WAYS; way++) begin
          item_s15.bucket[way] = item_s15.target.bucket;
        end
      end
      OP_NONE: begin
      end
      default: begin
      end
    endcase
  end

  // S16 to S19 stage registers
  lookup_op_e   op_s16;
  lookup_op_e   op_s17;
  lookup_op_e   op_s18;
  lookup_op_e   op_s19;
  lookup_item_t item_s16;
  lookup_item_t item_s17;
  lookup_item_t item_s18;
  lookup_item_t item_s19;
  pkt_ctrl_t    ctrl_s16;
  pkt_ctrl_t    ctrl_s17;
  pkt_ctrl_t    ctrl_s18;
  phv_t         phv_s16;
  phv_t         phv_s17;
  phv_t         phv_s18;
  maint_t       maint_s16;
  maint_t       maint_s17;
  maint_t       maint_s18;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s16         <= OP_NONE;
      op_s17         <= OP_NONE;
      op_s18         <= OP_NONE;
      op_s19         <= OP_NONE;
      ctrl_s16       <= '0;
      ctrl_s17       <= '0;
      ctrl_s18       <= '0;
      front_ctrl_s19 <= '0;
    end else if (pipe_en) begin
      op_s16         <= op_s15;
      op_s17         <= op_s16;
      op_s18         <= op_s17;
      op_s19         <= op_s18;
      ctrl_s16       <= class_lookup_ctrl_s15;
      ctrl_s17       <= ctrl_s16;
      ctrl_s18       <= ctrl_s17;
      front_ctrl_s19 <= ctrl_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      item_s16        <= item_s15;
      item_s17        <= item_s16;
      item_s18        <= item_s17;
      item_s19        <= item_s18;
      phv_s16         <= class_lookup_phv_s15;
      phv_s17         <= phv_s16;
      phv_s18         <= phv_s17;
      front_phv_s19   <= phv_s18;
      maint_s16       <= class_lookup_maint_s15;
      maint_s17       <= maint_s16;
      maint_s18       <= maint_s17;
      front_maint_s19 <= maint_s18;
    end
  end

  assign front_item_s15 = item_s15;

  always_comb begin
    front_item_s16    = item_s16;
    front_item_s16.op = op_s16;
    front_item_s17    = item_s17;
    front_item_s17.op = op_s17;
    front_item_s18    = item_s18;
    front_item_s18.op = op_s18;
    front_item_s19    = item_s19;
    front_item_s19.op = op_s19;
  end

endmodule
