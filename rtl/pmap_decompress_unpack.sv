module pmap_decompress_unpack
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;
  import pmap_decompress_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      pipe_en,
    // the unpack reads only the header position, frame length, bank and carrier
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_ctrl_t                                                 parser_class_ctrl_s12,
    input  phv_t                                                      parser_class_phv_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    input  format_raw_t                            [1:0][FORMATS-1:0] ctrl_format_table,
    output decomp_fields_t                                            decomp_ctx_fields_s15,
    output pmap_lookup_pkg::lookup_decomp_length_t                    decomp_lookup_length_s15
);

  localparam int unsigned CHECKSUM_WORDS = 10;
  localparam int unsigned END_W = HDR_OFFSET_W + 1;
  localparam int unsigned CRC8_BYTES = 1;
  localparam int unsigned CRC32_BYTES = 4;
  localparam logic [15:0] CHECKSUM_GOOD = 16'hFFFF;
  localparam logic [FIELD_END_W-1:0] BYTE_ROUND = FIELD_END_W'(7);

  typedef logic [COMP_HDR_BYTES-1:0][7:0] comp_bytes_t;
  typedef logic [15:0] word_t;
  typedef logic [END_W-1:0] end_t;

  // header position and frame
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    hdr_offset_t          comp_offset;
    logic                 length_known;
    frame_len_t           frame_length;
  } frame_t;

  // fields of the embedded headers an IR needs
  typedef struct packed {
    logic        fit;
    logic [7:0]  tos;
    logic [7:0]  ttl;
    logic        df;
    logic [15:0] ip_id;
    logic [15:0] ip_length;
    logic [15:0] udp_checksum;
    logic        padding;
    logic        marker;
    logic [6:0]  payload_type;
    logic [31:0] timestamp;
  } embedded_t;

  // s13 record
  typedef struct packed {
    frame_t                 frame;
    comp_bytes_t            bytes;
    format_entry_t          entry;
    logic                   entry_good;
    logic [5:0]             crc_width;
    logic [FIELD_END_W-1:0] end_sn;
    logic [FIELD_END_W-1:0] end_ts;
    logic [FIELD_END_W-1:0] end_id;
    logic [FIELD_END_W-1:0] end_crc;
    logic [FIELD_END_W-4:0] field_bytes;
    logic                   stride_zero;
    embedded_t              embedded;
    word_t                  checksum_sum;
    word_t                  checksum_carry;
    logic [31:0]            product_low;
    logic [15:0]            product_high;
  } front_t;

  // s14 record
  typedef struct packed {
    frame_t                   frame;
    comp_bytes_t              bytes;
    format_entry_t            entry;
    logic                     entry_good;
    logic [SN_W-1:0]          field_sn;
    logic [TS_W-1:0]          field_ts;
    logic [15:0]              field_ip_id;
    logic [CRC_W-1:0]         field_crc;
    logic [COMP_LENGTH_W-1:0] field_length;
    logic [15:0]              field_ip_length;
    logic [15:0]              field_checksum;
    logic [COMP_LENGTH_W-1:0] dyn_length;
    logic [CRC_W-1:0]         dyn_crc;
    embedded_t                embedded;
    logic                     checksum_good;
    logic [31:0]              product;
  } middle_t;

  function automatic word_t get16(input comp_bytes_t bytes, input int unsigned index);
    return {bytes[index], bytes[index+1]};
  endfunction

  function automatic logic [31:0] get32(input comp_bytes_t bytes, input int unsigned index);
    return {get16(bytes, index), get16(bytes, index + 2)};
  endfunction

  // 3:2 compressor with the carry wrapped around, as one's-complement sums allow
  function automatic logic [31:0] compress(input word_t a, input word_t b, input word_t c);
    word_t sum;
    word_t carry;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    return {sum, carry[14:0], carry[15]};
  endfunction

  // the bits of a field that ends at bit end of the bit field, right-aligned
  function automatic lsb_value_t field_bits(input logic [FIELD_BITS-1:0] field,
                                            input logic [FIELD_END_W-1:0] field_end,
                                            input logic [5:0] width);
    logic [FIELD_END_W-1:0] shift;
    shift = FIELD_END_W'(FIELD_BITS) - field_end;
    return lsb_value_t'(field >> shift) & width_mask(32'(width));
  endfunction

  // s12: entry, widths and their prefix sums, embedded header checks
  logic                              packet_s12;
  comp_bytes_t                       bytes_s12;
  decomp_type_e                      type_s12;
  decomp_kind_e                      kind_s12;
  logic                              ipv6_s12;
  front_t                            front_s12;
  logic         [              15:0] stride_s12;
  logic         [   FIELD_END_W-1:0] id_bits_s12;
  logic         [              15:0] ip_payload_s12;
  hdr_offset_t                       ip_header_end_s12;
  logic                              ip_fit_s12;
  logic                              udp_fit_s12;
  logic                              rtp_fit_s12;
  word_t        [CHECKSUM_WORDS-1:0] checksum_word_s12;
  logic         [              31:0] level1_a;
  logic         [              31:0] level1_b;
  logic         [              31:0] level1_c;
  logic         [              31:0] level2_a;
  logic         [              31:0] level2_b;
  logic         [              31:0] level3;
  logic         [              31:0] level4;
  logic         [              31:0] level5;

  assign packet_s12 = parser_class_ctrl_s12.valid && (parser_class_ctrl_s12.maint_op == MAINT_NONE)
      && parser_class_phv_s12.comp_valid;
  assign bytes_s12 = comp_bytes_t'(parser_class_phv_s12.comp);
  assign type_s12 = decomp_type_e'(bytes_s12[TYPE_BYTE][7:6]);
  assign kind_s12 = decomp_kind_e'(bytes_s12[KIND_BYTE][7:6]);
  assign ipv6_s12 = bytes_s12[KIND_BYTE][5];

  always_comb begin
    front_s12 = '0;
    front_s12.frame.carrier = parser_class_ctrl_s12.user.carrier;
    front_s12.frame.comp_offset = parser_class_phv_s12.comp_offset;
    front_s12.frame.length_known = parser_class_ctrl_s12.length_known;
    front_s12.frame.frame_length = parser_class_ctrl_s12.frame_length;
    front_s12.bytes = bytes_s12;

    // format entry of the packet's bank
    front_s12.entry = format_fields(
        ctrl_format_table[parser_class_ctrl_s12.bank][bytes_s12[TYPE_BYTE][FORMAT_W-1:0]]);
    front_s12.crc_width = crc_bits(decomp_crc_index_e'(front_s12.entry.crc_select));
    case (type_s12)
      PACKET_COMPRESSED: begin
        front_s12.entry_good = (front_s12.entry.k_sn != '0) &&
            (front_s12.entry.k_sn <= K_SN_W'(K_SN_MAX)) &&
            ((front_s12.entry.k_ts <= K_TS_W'(K_TS_MAX_PART)) ||
             (front_s12.entry.k_ts == K_TS_W'(K_TS_WHOLE)));
      end
      PACKET_IR_DYN, PACKET_IR: begin
        front_s12.entry_good = (front_s12.entry.crc_select == CRC_SELECT_8) ||
            (front_s12.entry.crc_select == CRC_SELECT_32);
      end
      PACKET_UNUSED: begin
        front_s12.entry_good = 1'b0;
      end
      default: begin
        front_s12.entry_good = 1'b0;
      end
    endcase
    front_s12.entry_good = front_s12.entry_good &&
        (front_s12.entry.packet_type == format_type_e'(type_s12));

    // bit field order SN, TS_scaled, IP ID, CRC; each end is its own sum, none waits on another
    id_bits_s12 = front_s12.entry.carries_ip_id ? FIELD_END_W'(IP_ID_BITS) : '0;
    front_s12.end_sn = FIELD_END_W'(front_s12.entry.k_sn);
    front_s12.end_ts = FIELD_END_W'(front_s12.entry.k_sn) + FIELD_END_W'(front_s12.entry.k_ts);
    front_s12.end_id = FIELD_END_W'(front_s12.entry.k_sn) + FIELD_END_W'(front_s12.entry.k_ts) +
        id_bits_s12;
    front_s12.end_crc = FIELD_END_W'(front_s12.entry.k_sn) + FIELD_END_W'(front_s12.entry.k_ts) +
        id_bits_s12 + FIELD_END_W'(front_s12.crc_width);
    front_s12.field_bytes = (FIELD_END_W - 3)'((FIELD_END_W'(front_s12.entry.k_sn) +
                                                FIELD_END_W'(front_s12.entry.k_ts) +
                                                id_bits_s12 + FIELD_END_W'(front_s12.crc_width) +
                                                BYTE_ROUND) >> 3);

    // timestamp product of an IR in two 16x16 multiplies; a zero stride counts as one later
    stride_s12 = get16(bytes_s12, IR_STRIDE_BYTE);
    front_s12.stride_zero = stride_s12 == '0;
    front_s12.product_low = 32'(stride_s12) * 32'(get16(bytes_s12, IR_TS_BYTE + 2));
    front_s12.product_high = stride_s12 * get16(bytes_s12, IR_TS_BYTE);

    // embedded headers of an IR
    front_s12.embedded.tos = parser_class_phv_s12.ip.tos;
    front_s12.embedded.ttl = parser_class_phv_s12.ip.ttl;
    front_s12.embedded.df = !ipv6_s12 && parser_class_phv_s12.ip.flags[IPV4_DF_BIT];
    front_s12.embedded.ip_id = ipv6_s12 ? '0 : parser_class_phv_s12.ip.ip_id;
    front_s12.embedded.ip_length = parser_class_phv_s12.ip.length;
    front_s12.embedded.udp_checksum = (kind_s12 == KIND_UDP) || (kind_s12 == KIND_RTP) ?
        parser_class_phv_s12.udp.checksum : '0;
    if (kind_s12 == KIND_RTP) begin
      front_s12.embedded.padding = parser_class_phv_s12.rtp.padding;
      front_s12.embedded.marker = parser_class_phv_s12.rtp.marker;
      front_s12.embedded.payload_type = parser_class_phv_s12.rtp.payload_type;
      front_s12.embedded.timestamp = parser_class_phv_s12.rtp.timestamp;
    end

    ip_payload_s12 = ipv6_s12 ? parser_class_phv_s12.ip.length :
        parser_class_phv_s12.ip.length - 16'(IPV4_BYTES);
    ip_header_end_s12 = parser_class_phv_s12.ip_offset +
        (ipv6_s12 ? hdr_offset_t'(IPV6_BYTES) : hdr_offset_t'(IPV4_BYTES));
    ip_fit_s12 = parser_class_phv_s12.ip_valid &&
        (parser_class_phv_s12.ip.version6 == ipv6_s12) &&
        (parser_class_phv_s12.ip_offset ==
         parser_class_phv_s12.comp_offset + hdr_offset_t'(IR_PREFIX_BYTES)) &&
        (ipv6_s12 || ((parser_class_phv_s12.ip.ihl == IPV4_IHL) &&
                      !parser_class_phv_s12.ip.flags[IPV4_RESERVED_BIT] &&
                      !parser_class_phv_s12.ip.flags[IPV4_MF_BIT] &&
                      (parser_class_phv_s12.ip.fragment == '0)));
    udp_fit_s12 = ((kind_s12 != KIND_UDP) && (kind_s12 != KIND_RTP)) ||
        (parser_class_phv_s12.udp_valid && (parser_class_phv_s12.udp_offset == ip_header_end_s12)
         && (parser_class_phv_s12.udp.length == ip_payload_s12));
    rtp_fit_s12 = (kind_s12 != KIND_RTP) ||
        (parser_class_phv_s12.rtp_valid &&
         (parser_class_phv_s12.rtp_offset == ip_header_end_s12 + hdr_offset_t'(UDP_BYTES)) &&
         (parser_class_phv_s12.rtp.version == RTP_VERSION) &&
         !parser_class_phv_s12.rtp.extension && (parser_class_phv_s12.rtp.csrc_count == '0) &&
         (parser_class_phv_s12.rtp.sequence_number == get16(bytes_s12, IR_SN_BYTE)));
    front_s12.embedded.fit = (kind_s12 != KIND_INVALID) && ip_fit_s12 && udp_fit_s12 && rtp_fit_s12;

    // IPv4 header checksum, reduced to two words
    checksum_word_s12[0] = {IPV4_VERSION, parser_class_phv_s12.ip.ihl, parser_class_phv_s12.ip.tos};
    checksum_word_s12[1] = parser_class_phv_s12.ip.length;
    checksum_word_s12[2] = parser_class_phv_s12.ip.ip_id;
    checksum_word_s12[3] = {parser_class_phv_s12.ip.flags, parser_class_phv_s12.ip.fragment};
    checksum_word_s12[4] = {parser_class_phv_s12.ip.ttl, parser_class_phv_s12.ip.protocol};
    checksum_word_s12[5] = parser_class_phv_s12.ip.checksum;
    checksum_word_s12[6] = parser_class_phv_s12.ip.src_addr[31:16];
    checksum_word_s12[7] = parser_class_phv_s12.ip.src_addr[15:0];
    checksum_word_s12[8] = parser_class_phv_s12.ip.dst_addr[31:16];
    checksum_word_s12[9] = parser_class_phv_s12.ip.dst_addr[15:0];
    level1_a = compress(checksum_word_s12[0], checksum_word_s12[1], checksum_word_s12[2]);
    level1_b = compress(checksum_word_s12[3], checksum_word_s12[4], checksum_word_s12[5]);
    level1_c = compress(checksum_word_s12[6], checksum_word_s12[7], checksum_word_s12[8]);
    level2_a = compress(level1_a[31:16], level1_a[15:0], level1_b[31:16]);
    level2_b = compress(level1_b[15:0], level1_c[31:16], level1_c[15:0]);
    level3 = compress(level2_a[31:16], level2_a[15:0], level2_b[31:16]);
    level4 = compress(level3[31:16], level3[15:0], level2_b[15:0]);
    level5 = compress(level4[31:16], level4[15:0], checksum_word_s12[9]);
    front_s12.checksum_sum = level5[31:16];
    front_s12.checksum_carry = level5[15:0];
  end

  // s13
  logic   packet_s13;
  front_t front_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s13 <= 1'b0;
    end else if (pipe_en) begin
      packet_s13 <= packet_s12;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      front_s13 <= front_s12;
    end
  end

  // s13: bit field shifts, byte lengths, checksum and product sums
  logic    [   FIELD_BITS-1:0] field_s13;
  logic    [COMP_LENGTH_W-1:0] field_base_s13;
  logic    [COMP_LENGTH_W-1:0] dyn_crc_at_s13;
  logic    [             16:0] checksum_total_s13;
  word_t                       checksum_folded_s13;
  middle_t                     middle_s13;

  always_comb begin
    for (int unsigned index = 0; index < FIELD_BYTES; index++) begin
      field_s13[FIELD_BITS-1-8*index-:8] = front_s13.bytes[COMMON_BYTES+index];
    end

    middle_s13 = '0;
    middle_s13.frame = front_s13.frame;
    middle_s13.bytes = front_s13.bytes;
    middle_s13.entry = front_s13.entry;
    middle_s13.entry_good = front_s13.entry_good;
    middle_s13.embedded = front_s13.embedded;

    // compressed format
    middle_s13.field_sn = SN_W'(field_bits(field_s13, front_s13.end_sn, 6'(front_s13.entry.k_sn)));
    middle_s13.field_ts = field_bits(field_s13, front_s13.end_ts, front_s13.entry.k_ts);
    middle_s13.field_ip_id =
        16'(field_bits(field_s13, front_s13.end_id, front_s13.entry.carries_ip_id ? 6'd16 : 6'd0));
    middle_s13.field_crc = field_bits(field_s13, front_s13.end_crc, front_s13.crc_width);
    field_base_s13 = COMP_LENGTH_W'(COMMON_BYTES) + COMP_LENGTH_W'(front_s13.field_bytes);
    middle_s13.field_length = field_base_s13 +
        (front_s13.entry.carries_length ? COMP_LENGTH_W'(LENGTH_FIELD_BYTES) : '0);

    // byte fields after the bit field, picked by comparing the byte count with constants
    middle_s13.field_ip_length = '0;
    middle_s13.field_checksum = '0;
    for (int unsigned index = COMMON_BYTES; index < COMP_HDR_BYTES - 1; index++) begin
      if (32'(front_s13.field_bytes) == index - COMMON_BYTES) begin
        middle_s13.field_ip_length = get16(front_s13.bytes, index);
      end
      if (32'(front_s13.field_bytes) == index - COMMON_BYTES -
          (front_s13.entry.carries_length ? LENGTH_FIELD_BYTES : 0)) begin
        middle_s13.field_checksum = get16(front_s13.bytes, index);
      end
    end

    // IR-DYN: the CRC follows the optional UDP checksum
    dyn_crc_at_s13 = COMP_LENGTH_W'(DYN_CHECKSUM_BYTE) +
        (front_s13.bytes[KIND_BYTE][DYN_CHECKSUM_FLAG_BIT] ?
         COMP_LENGTH_W'(CHECKSUM_FIELD_BYTES) : '0);
    if (front_s13.entry.crc_select == CRC_SELECT_32) begin
      middle_s13.dyn_length = dyn_crc_at_s13 + COMP_LENGTH_W'(CRC32_BYTES);
      middle_s13.dyn_crc = front_s13.bytes[KIND_BYTE][DYN_CHECKSUM_FLAG_BIT] ?
          get32(front_s13.bytes, DYN_CHECKSUM_BYTE + CHECKSUM_FIELD_BYTES) :
          get32(front_s13.bytes, DYN_CHECKSUM_BYTE);
    end else begin
      middle_s13.dyn_length = dyn_crc_at_s13 + COMP_LENGTH_W'(CRC8_BYTES);
      middle_s13.dyn_crc = CRC_W'(front_s13.bytes[KIND_BYTE][DYN_CHECKSUM_FLAG_BIT] ?
                                  front_s13.bytes[DYN_CHECKSUM_BYTE+CHECKSUM_FIELD_BYTES] :
                                  front_s13.bytes[DYN_CHECKSUM_BYTE]);
    end

    // end-around carry add of the checksum
    checksum_total_s13 = 17'(front_s13.checksum_sum) + 17'(front_s13.checksum_carry);
    checksum_folded_s13 = checksum_total_s13[15:0] + 16'(checksum_total_s13[16]);
    middle_s13.checksum_good = (checksum_folded_s13 == CHECKSUM_GOOD) ||
        (checksum_folded_s13 == '0);

    middle_s13.product = front_s13.stride_zero ? get32(front_s13.bytes, IR_TS_BYTE) :
        front_s13.product_low + {front_s13.product_high, 16'd0};
  end

  // s14
  logic    packet_s14;
  middle_t middle_s14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s14 <= 1'b0;
    end else if (pipe_en) begin
      packet_s14 <= packet_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      middle_s14 <= middle_s13;
    end
  end

  // s14: record by packet type, bounds and verdict
  comp_bytes_t                            bytes_s14;
  decomp_type_e                           type_s14;
  decomp_kind_e                           kind_s14;
  logic                                   ipv6_s14;
  logic                                   rtp_kind_s14;
  end_t                                   end_s14;
  end_t                                   end_checksum_s14;
  logic                                   past_end_s14;
  logic                                   past_end_checksum_s14;
  logic                                   length_unknown_s14;
  decomp_fields_t                         fields_s14;
  pmap_lookup_pkg::lookup_decomp_length_t length_s14;

  function automatic logic past_limit(input end_t header_end, input logic length_known,
                                      input frame_len_t frame_length);
    return (header_end > end_t'(HDR_BYTES)) ||
        (length_known && (frame_len_t'(header_end) > frame_length));
  endfunction

  assign bytes_s14 = middle_s14.bytes;
  assign type_s14 = decomp_type_e'(bytes_s14[TYPE_BYTE][7:6]);
  assign kind_s14 = decomp_kind_e'(bytes_s14[KIND_BYTE][7:6]);
  assign ipv6_s14 = bytes_s14[KIND_BYTE][5];
  assign rtp_kind_s14 = kind_s14 == KIND_RTP;

  always_comb begin
    fields_s14                 = '0;
    fields_s14.valid           = packet_s14;
    fields_s14.packet_type     = type_s14;
    fields_s14.carrier         = middle_s14.frame.carrier;
    fields_s14.cid             = {bytes_s14[CID_HIGH_BYTE][CID_W-9:0], bytes_s14[CID_LOW_BYTE]};
    fields_s14.format          = bytes_s14[TYPE_BYTE][FORMAT_W-1:0];
    fields_s14.crc_index       = decomp_crc_index_e'(middle_s14.entry.crc_select);
    fields_s14.embedded_offset = middle_s14.frame.comp_offset + hdr_offset_t'(IR_PREFIX_BYTES);

    case (type_s14)
      PACKET_COMPRESSED: begin
        fields_s14.carries_length = middle_s14.entry.carries_length;
        fields_s14.carries_marker = middle_s14.entry.carries_marker;
        fields_s14.carries_ip_id = middle_s14.entry.carries_ip_id;
        fields_s14.carries_ts = middle_s14.entry.k_ts != '0;
        fields_s14.k_sn = middle_s14.entry.k_sn;
        fields_s14.k_ts = middle_s14.entry.k_ts;
        fields_s14.p_sn = middle_s14.entry.p_sn;
        fields_s14.p_ts = middle_s14.entry.p_ts;
        fields_s14.sn = middle_s14.field_sn;
        fields_s14.ts_scaled = middle_s14.field_ts;
        fields_s14.ip_id = middle_s14.field_ip_id;
        fields_s14.crc = middle_s14.field_crc;
        fields_s14.marker = middle_s14.entry.carries_marker && bytes_s14[TYPE_BYTE][5];
        fields_s14.ip_length = middle_s14.entry.carries_length ? middle_s14.field_ip_length : '0;
        fields_s14.udp_checksum = middle_s14.field_checksum;
        fields_s14.length = middle_s14.field_length;
      end
      PACKET_IR_DYN: begin
        fields_s14.carries_length = 1'b1;
        fields_s14.carries_marker = 1'b1;
        fields_s14.carries_ip_id = !ipv6_s14;
        fields_s14.carries_ts = rtp_kind_s14;
        fields_s14.k_sn = K_SN_W'(SN_W);
        fields_s14.k_ts = K_TS_W'(TS_W);
        fields_s14.sn = get16(bytes_s14, DYN_SN_BYTE);
        fields_s14.ts_scaled = get32(bytes_s14, DYN_TS_BYTE);
        fields_s14.ip_id = get16(bytes_s14, DYN_IP_ID_BYTE);
        fields_s14.crc = middle_s14.dyn_crc;
        fields_s14.marker = bytes_s14[TYPE_BYTE][5];
        fields_s14.ip_length = get16(bytes_s14, DYN_LENGTH_BYTE);
        fields_s14.udp_checksum = bytes_s14[KIND_BYTE][DYN_CHECKSUM_FLAG_BIT] ?
            get16(bytes_s14, DYN_CHECKSUM_BYTE) : '0;
        fields_s14.length = middle_s14.dyn_length;
        fields_s14.dynamic.checksum_present = bytes_s14[KIND_BYTE][DYN_CHECKSUM_FLAG_BIT];
        fields_s14.dynamic.padding = bytes_s14[KIND_BYTE][DYN_PADDING_BIT];
        fields_s14.dynamic.df = bytes_s14[KIND_BYTE][DYN_DF_BIT];
        fields_s14.dynamic.tos = bytes_s14[DYN_TOS_BYTE];
        fields_s14.dynamic.ttl = bytes_s14[DYN_TTL_BYTE];
        fields_s14.dynamic.payload_type = bytes_s14[DYN_PT_BYTE][6:0];
        fields_s14.dynamic.mode = fb_mode_e'(bytes_s14[DYN_MODE_BYTE][MODE_LOW_BIT+:2]);
        fields_s14.dynamic.incarnation = bytes_s14[DYN_MODE_BYTE][FB_INCARNATION_W-1:0];
        fields_s14.dynamic.stride = get16(bytes_s14, DYN_STRIDE_BYTE);
        fields_s14.dynamic.residue = get32(bytes_s14, DYN_RESIDUE_BYTE);
      end
      PACKET_IR: begin
        fields_s14.carries_length = 1'b1;
        fields_s14.carries_marker = rtp_kind_s14;
        fields_s14.carries_ip_id = !ipv6_s14;
        fields_s14.carries_ts = rtp_kind_s14;
        fields_s14.k_sn = K_SN_W'(SN_W);
        fields_s14.k_ts = K_TS_W'(TS_W);
        fields_s14.sn = get16(bytes_s14, IR_SN_BYTE);
        fields_s14.ts_scaled = get32(bytes_s14, IR_TS_BYTE);
        fields_s14.ip_id = middle_s14.embedded.ip_id;
        fields_s14.crc = (middle_s14.entry.crc_select == CRC_SELECT_32) ?
            get32(bytes_s14, IR_CRC_BYTE) : CRC_W'(bytes_s14[IR_CRC_BYTE+3]);
        fields_s14.marker = middle_s14.embedded.marker;
        fields_s14.ip_length = middle_s14.embedded.ip_length;
        fields_s14.udp_checksum = middle_s14.embedded.udp_checksum;
        fields_s14.length = COMP_LENGTH_W'(IR_PREFIX_BYTES) + rebuilt_length(kind_s14, ipv6_s14);
        fields_s14.dynamic.checksum_present = middle_s14.embedded.udp_checksum != '0;
        fields_s14.dynamic.padding = middle_s14.embedded.padding;
        fields_s14.dynamic.df = middle_s14.embedded.df;
        fields_s14.dynamic.tos = middle_s14.embedded.tos;
        fields_s14.dynamic.ttl = middle_s14.embedded.ttl;
        fields_s14.dynamic.payload_type = middle_s14.embedded.payload_type;
        fields_s14.dynamic.stride = get16(bytes_s14, IR_STRIDE_BYTE);
        fields_s14.dynamic.residue          = rtp_kind_s14 ?
            middle_s14.embedded.timestamp - middle_s14.product : '0;
        fields_s14.dynamic.mode = fb_mode_e'(bytes_s14[TYPE_BYTE][MODE_LOW_BIT+:2]);
        fields_s14.dynamic.incarnation = bytes_s14[KIND_BYTE][FB_INCARNATION_W-1:0];
      end
      PACKET_UNUSED: begin
      end
      default: begin
      end
    endcase

    if ((type_s14 == PACKET_IR_DYN) || (type_s14 == PACKET_IR)) begin
      fields_s14.dynamic.kind = kind_s14;
      fields_s14.dynamic.ipv6 = ipv6_s14;
      fields_s14.dynamic.dts  = rtp_kind_s14 ? fields_s14.ts_scaled[SN_W-1:0] - fields_s14.sn : '0;
      fields_s14.dynamic.did  = ipv6_s14 ? '0 : fields_s14.ip_id - fields_s14.sn;
    end

    // bounds of the header, with and without a compressed format's UDP checksum
    end_s14 = end_t'(middle_s14.frame.comp_offset) + end_t'(fields_s14.length);
    end_checksum_s14 = end_s14 + end_t'(CHECKSUM_FIELD_BYTES);
    past_end_s14 =
        past_limit(end_s14, middle_s14.frame.length_known, middle_s14.frame.frame_length);
    past_end_checksum_s14 =
        past_limit(end_checksum_s14, middle_s14.frame.length_known, middle_s14.frame.frame_length);
    length_unknown_s14 = (type_s14 == PACKET_COMPRESSED) &&
        !middle_s14.entry.carries_length && !middle_s14.frame.length_known;

    fields_s14.format_error = packet_s14 && ((type_s14 == PACKET_UNUSED) ||
        !middle_s14.entry_good || past_end_s14 || length_unknown_s14 ||
        ((type_s14 == PACKET_IR) && !(middle_s14.embedded.fit &&
                                      (ipv6_s14 || middle_s14.checksum_good))));
    fields_s14.checksum_end_error = packet_s14 && (type_s14 == PACKET_COMPRESSED) &&
        past_end_checksum_s14;

    // payload without and with the udp checksum
    length_s14.carried = fields_s14.carries_length;
    length_s14.ip_length = fields_s14.ip_length;
    length_s14.payload_length = middle_s14.frame.frame_length - frame_len_t'(end_s14);
    length_s14.payload_length_checksum =
        middle_s14.frame.frame_length - frame_len_t'(end_checksum_s14);

    // A checksum past the frame end makes the header malformed when the key word's flag is set,
    // and the lookup drops it ahead of the length check. The payload without the checksum stands
    // in for a wrapped one.
    if (past_end_checksum_s14) begin
      length_s14.payload_length_checksum = length_s14.payload_length;
    end
    length_s14.checksum_past_end = fields_s14.checksum_end_error;
    length_s14.checksum_present  = (type_s14 == PACKET_IR) && fields_s14.dynamic.checksum_present;
  end

  // s15 outputs
  logic           valid_s15;
  decomp_fields_t fields_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s15 <= 1'b0;
    end else if (pipe_en) begin
      valid_s15 <= fields_s14.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fields_s15               <= fields_s14;
      decomp_lookup_length_s15 <= length_s14;
    end
  end

  always_comb begin
    decomp_ctx_fields_s15                    = fields_s15;
    decomp_ctx_fields_s15.valid              = valid_s15;
    decomp_ctx_fields_s15.format_error       = valid_s15 && fields_s15.format_error;
    decomp_ctx_fields_s15.checksum_end_error = valid_s15 && fields_s15.checksum_end_error;
  end

endmodule
