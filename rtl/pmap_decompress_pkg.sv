package pmap_decompress_pkg;

  import pmap_pkg::*;
  import pmap_format_pkg::*;

  // compressed header layout
  localparam int unsigned CID_W = 15;
  localparam int unsigned KIND_W = 2;
  localparam int unsigned CID_HIGH_BYTE = 0;
  localparam int unsigned CID_LOW_BYTE = 1;
  localparam int unsigned TYPE_BYTE = 2;
  localparam int unsigned KIND_BYTE = 3;
  localparam int unsigned COMMON_BYTES = 3;
  localparam int unsigned FIELD_BYTES = 12;
  localparam int unsigned FIELD_BITS = FIELD_BYTES * 8;
  localparam int unsigned FIELD_END_W = 8;
  localparam int unsigned IP_ID_BITS = 16;
  localparam int unsigned LENGTH_FIELD_BYTES = 2;
  localparam int unsigned CHECKSUM_FIELD_BYTES = 2;
  localparam int unsigned COMP_LENGTH_W = 7;

  // IR prefix bytes
  localparam int unsigned IR_PREFIX_BYTES = 16;
  localparam int unsigned IR_SN_BYTE = 4;
  localparam int unsigned IR_STRIDE_BYTE = 6;
  localparam int unsigned IR_TS_BYTE = 8;
  localparam int unsigned IR_CRC_BYTE = 12;
  localparam int unsigned MODE_LOW_BIT = 4;

  // IR-DYN bytes
  localparam int unsigned DYN_TOS_BYTE = 4;
  localparam int unsigned DYN_TTL_BYTE = 5;
  localparam int unsigned DYN_PT_BYTE = 6;
  localparam int unsigned DYN_MODE_BYTE = 7;
  localparam int unsigned DYN_SN_BYTE = 8;
  localparam int unsigned DYN_IP_ID_BYTE = 10;
  localparam int unsigned DYN_STRIDE_BYTE = 12;
  localparam int unsigned DYN_TS_BYTE = 14;
  localparam int unsigned DYN_RESIDUE_BYTE = 18;
  localparam int unsigned DYN_LENGTH_BYTE = 22;
  localparam int unsigned DYN_CHECKSUM_BYTE = 24;
  localparam int unsigned DYN_CHECKSUM_FLAG_BIT = 4;
  localparam int unsigned DYN_PADDING_BIT = 3;
  localparam int unsigned DYN_DF_BIT = 2;

  // rebuilt header lengths
  localparam int unsigned IPV4_BYTES = 20;
  localparam int unsigned IPV6_BYTES = 40;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned RTP_BYTES = 12;
  localparam logic [3:0] IPV4_IHL = 4'd5;
  localparam logic [3:0] IPV4_VERSION = 4'd4;
  localparam logic [1:0] RTP_VERSION = 2'd2;
  localparam int unsigned IPV4_DF_BIT = 1;
  localparam int unsigned IPV4_MF_BIT = 0;
  localparam int unsigned IPV4_RESERVED_BIT = 2;

  // field widths
  localparam int unsigned SN_W = 16;
  localparam int unsigned TS_W = 32;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned K_SN_MAX = 16;
  localparam int unsigned K_TS_MAX_PART = 16;
  localparam int unsigned K_TS_WHOLE = 32;

  // decoding
  localparam int unsigned LSB_W = 32;
  localparam int unsigned LSB_SELECT_W = LSB_W + 1;
  localparam int unsigned LSB_HIGH_ADDS = 4;
  localparam int unsigned LSB_SELECTS = 3;
  localparam int unsigned CANDIDATES = 4;

  typedef enum logic [1:0] {
    PACKET_COMPRESSED = 2'd0,
    PACKET_IR_DYN     = 2'd1,
    PACKET_IR         = 2'd2,
    PACKET_UNUSED     = 2'd3
  } decomp_type_e;

  typedef enum logic [KIND_W-1:0] {
    KIND_IP      = 2'd0,
    KIND_UDP     = 2'd1,
    KIND_RTP     = 2'd2,
    KIND_INVALID = 2'd3
  } decomp_kind_e;

  typedef enum logic [1:0] {
    CRC_INDEX_3  = 2'd0,
    CRC_INDEX_7  = 2'd1,
    CRC_INDEX_8  = 2'd2,
    CRC_INDEX_32 = 2'd3
  } decomp_crc_index_e;

  // candidate order, which is also the repair order
  typedef enum logic [1:0] {
    CANDIDATE_PRIMARY = 2'd0,
    CANDIDATE_WRAP    = 2'd1,
    CANDIDATE_PREV    = 2'd2,
    CANDIDATE_STRIDE  = 2'd3
  } decomp_candidate_e;

  typedef logic [CID_W-1:0] cid_t;
  typedef logic [LSB_W-1:0] lsb_value_t;
  typedef logic [1:0] lsb_select_t;

  // dynamic fields sent in IR and IR-DYN
  typedef struct packed {
    decomp_kind_e                kind;
    logic                        ipv6;
    logic                        checksum_present;
    logic                        padding;
    logic                        df;
    logic [7:0]                  tos;
    logic [7:0]                  ttl;
    logic [6:0]                  payload_type;
    logic [15:0]                 stride;
    logic [31:0]                 residue;
    logic [15:0]                 dts;
    logic [15:0]                 did;
    fb_mode_e                    mode;
    logic [FB_INCARNATION_W-1:0] incarnation;
  } decomp_dynamic_t;

  // unpacked compressed header, one per packet at S15
  typedef struct packed {
    logic                     valid;
    logic                     format_error;
    logic                     checksum_end_error;
    decomp_type_e             packet_type;
    logic [CARRIER_W-1:0]     carrier;
    cid_t                     cid;
    logic [FORMAT_W-1:0]      format;
    decomp_crc_index_e        crc_index;
    logic                     carries_length;
    logic                     carries_marker;
    logic                     carries_ip_id;
    logic                     carries_ts;
    logic [K_SN_W-1:0]        k_sn;
    logic [K_TS_W-1:0]        k_ts;
    logic [OFFSET_P_W-1:0]    p_sn;
    logic [OFFSET_P_W-1:0]    p_ts;
    logic [SN_W-1:0]          sn;
    logic [TS_W-1:0]          ts_scaled;
    logic [15:0]              ip_id;
    logic [CRC_W-1:0]         crc;
    logic                     marker;
    logic [15:0]              ip_length;
    logic [15:0]              udp_checksum;
    logic [COMP_LENGTH_W-1:0] length;
    hdr_offset_t              embedded_offset;
    decomp_dynamic_t          dynamic;
  } decomp_fields_t;

  // per-packet fields the rebuild needs, carried from S15 to S25
  typedef struct packed {
    decomp_type_e             packet_type;
    decomp_kind_e             kind;
    logic                     ipv6;
    logic                     marker;
    logic                     carries_length;
    logic [15:0]              ip_length;
    logic [15:0]              udp_checksum;
    logic [COMP_LENGTH_W-1:0] length;
  } decomp_carried_t;

  // static fields of the context's key word
  typedef struct packed {
    decomp_kind_e kind;
    logic         ipv6;
    logic [7:0]   protocol;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [31:0]  ssrc;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [19:0]  flow_label;
  } decomp_static_t;

  // loop result after S25: the winning candidate and the context after the packet
  typedef struct packed {
    logic        rebuild;
    logic [15:0] sn;
    logic [31:0] ts_scaled;
    logic [15:0] dts;
    logic [15:0] did;
    logic [31:0] residue;
    logic [15:0] stride;
    logic [7:0]  tos;
    logic [7:0]  ttl;
    logic        df;
    logic        padding;
    logic        checksum_present;
    logic [6:0]  payload_type;
  } decomp_result_t;

  // one field's interval decode, prepared once per packet
  typedef struct packed {
    lsb_value_t                     low_mask;
    lsb_value_t                     select_bit;
    logic [LSB_SELECT_W-1:0]        select_threshold;
    logic                           select_high;
    lsb_value_t [LSB_HIGH_ADDS-1:0] high_add;
  } lsb_key_t;

  typedef struct packed {
    lsb_key_t                                            sn;
    lsb_key_t                                            ts;
    logic                                                carries_ts;
    logic                                                carries_ip_id;
    logic [LSB_HIGH_ADDS-1:0][SN_W-1:0]                  did_add;
    logic [LSB_SELECTS-1:0][LSB_HIGH_ADDS-1:0][SN_W-1:0] dts_add;
    logic [LSB_HIGH_ADDS-1:0][SN_W:0]                    implied_add;
  } decomp_decode_key_t;

  // context references one candidate set is decoded against
  typedef struct packed {
    logic [SN_W-1:0] sn_ref;
    logic [SN_W-1:0] sn_ref_prev;
    logic [TS_W-1:0] ts_ref;
    logic [TS_W-1:0] ts_ref_prev;
    logic [SN_W-1:0] dts;
    logic [SN_W-1:0] did;
    logic [SN_W-1:0] dts_prev;
    logic [SN_W-1:0] did_prev;
  } decomp_refs_t;

  typedef struct packed {
    logic [SN_W-1:0] sn;
    logic [TS_W-1:0] ts_scaled;
    logic [SN_W-1:0] dts;
    logic [SN_W-1:0] did;
  } decomp_candidate_t;

  function automatic logic [5:0] crc_bits(input decomp_crc_index_e index);
    case (index)
      CRC_INDEX_3:  return 6'd3;
      CRC_INDEX_7:  return 6'd7;
      CRC_INDEX_8:  return 6'd8;
      CRC_INDEX_32: return 6'd32;
      default:      return 6'd0;
    endcase
  endfunction

  function automatic logic [6:0] rebuilt_length(input decomp_kind_e kind, input logic ipv6);
    int unsigned length;
    length = ipv6 ? IPV6_BYTES : IPV4_BYTES;
    if ((kind == KIND_UDP) || (kind == KIND_RTP)) begin
      length += UDP_BYTES;
    end
    if (kind == KIND_RTP) begin
      length += RTP_BYTES;
    end
    return 7'(length);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decomp_carried_t carried_fields(input decomp_fields_t fields);
    decomp_carried_t carried;
    carried.packet_type    = fields.packet_type;
    carried.kind           = fields.dynamic.kind;
    carried.ipv6           = fields.dynamic.ipv6;
    carried.marker         = fields.marker;
    carried.carries_length = fields.carries_length;
    carried.ip_length      = fields.ip_length;
    carried.udp_checksum   = fields.udp_checksum;
    carried.length         = fields.length;
    return carried;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // key word in the control port's layout; expiry, valid, profile and mode are not static fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decomp_static_t static_fields(input logic [CTX_KEY_WORDS*32-1:0] key);
    decomp_static_t fields;
    fields.kind     = decomp_kind_e'(key[22:21]);
    fields.ipv6     = key[23];
    fields.protocol = key[40+:8];
    fields.src_port = key[64+:16];
    fields.dst_port = key[80+:16];
    fields.ssrc     = key[96+:32];
    for (int unsigned word = 0; word < 4; word++) begin
      fields.src_addr[(3-word)*32+:32] = key[(4+word)*32+:32];
      fields.dst_addr[(3-word)*32+:32] = key[(8+word)*32+:32];
    end
    fields.flow_label = key[12*32+:20];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic lsb_value_t width_mask(input int unsigned width);
    return (width >= LSB_W) ? '1 : lsb_value_t'((64'(1) << width) - 64'(1));
  endfunction

  // Interval decoding, split so the loop adds only once. With q = -p, M = 2^k - 1 and
  // C = (q & ~M) | r, the decoded value is (ref & ~M) + C + m 2^k, where the select
  // m = ((ref & M) + c) >> k is 0, 1 or 2 for the constant c = (q & M) + M - r. The select
  // is the high bit of c plus a compare of ref & M with 2^k - (c & M), which is shallower
  // than the sum. Every sum is formed in parallel and m picks one.
  function automatic lsb_key_t lsb_prepare(input int unsigned width, input logic [K_TS_W-1:0] k,
                                           input logic [OFFSET_P_W-1:0] p,
                                           input lsb_value_t received);
    lsb_key_t   key;
    lsb_value_t field;
    lsb_value_t offset;
    lsb_value_t step;
    lsb_value_t base;
    lsb_value_t select_add;
    logic       whole;
    field  = width_mask(width);
    whole  = 32'(k) >= width;
    offset = (lsb_value_t'(0) - {{(LSB_W - OFFSET_P_W) {p[OFFSET_P_W-1]}}, p}) & field;
    if (whole) begin
      key.low_mask         = field;
      key.select_bit       = '0;
      key.select_threshold = LSB_SELECT_W'(1) << LSB_W;
      key.select_high      = 1'b0;
      step                 = '0;
    end else begin
      key.low_mask = width_mask(32'(k));
      key.select_bit = lsb_value_t'(1) << k;
      select_add = (offset & key.low_mask) + key.low_mask - (received & key.low_mask);
      key.select_threshold = LSB_SELECT_W'(key.select_bit) -
          LSB_SELECT_W'(select_add & key.low_mask);
      key.select_high = |(select_add & key.select_bit);
      step = key.select_bit;
    end
    base = (offset & ~key.low_mask & field) | (received & key.low_mask);
    for (int unsigned index = 0; index < LSB_HIGH_ADDS; index++) begin
      key.high_add[index] = (base + lsb_value_t'(index) * step) & field;
    end
    return key;
  endfunction

  // each helper reads only its own part of a key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lsb_select_t lsb_select(input lsb_value_t reference, input lsb_key_t key);
    logic carry;
    carry = LSB_SELECT_W'(reference & key.low_mask) >= key.select_threshold;
    return {key.select_high && carry, key.select_high ^ carry};
  endfunction

  function automatic lsb_value_t lsb_masked(input int unsigned width, input lsb_value_t reference,
                                            input lsb_key_t key);
    return reference & ~key.low_mask & width_mask(width);
  endfunction

  function automatic lsb_value_t lsb_high(input int unsigned width, input lsb_value_t masked,
                                          input lsb_key_t key, input int unsigned index);
    return (masked + key.high_add[index]) & width_mask(width);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // reference form, for checks and single decodes outside the loop
  function automatic lsb_value_t lsb_decode(input int unsigned width, input lsb_value_t reference,
                                            input lsb_key_t key);
    lsb_value_t masked;
    lsb_value_t sums[LSB_SELECTS];
    lsb_select_t select;
    masked = lsb_masked(width, reference, key);
    for (int unsigned index = 0; index < LSB_SELECTS; index++) begin
      sums[index] = lsb_high(width, masked, key, index);
    end
    select = lsb_select(reference, key);
    return (select == 2'd0) ? sums[0] : ((select == 2'd1) ? sums[1] : sums[2]);
  endfunction

  // Implied timestamp for one select index: low bits t = SN + DTS with p = 2^(low - 1)
  // against ts_ref. total and shifted are formed side by side, and their carries tell
  // whether t lies below the reference's low bits, so the high half is ts_ref's high
  // half plus one, minus one or unchanged without a second add.
  function automatic lsb_value_t implied_ts(input int unsigned low_width, input int unsigned width,
                                            input lsb_value_t sn_masked, input lsb_value_t sn_add,
                                            input lsb_value_t sn_add_next, input lsb_value_t dts,
                                            input lsb_value_t ts_ref);
    logic       [LSB_W+1:0] total;
    logic       [LSB_W+1:0] shifted;
    lsb_value_t             low;
    lsb_value_t             reference_low;
    lsb_value_t             reference_inverse;
    lsb_value_t             high;
    lsb_value_t             high_next;
    logic                   below;
    logic                   negative;
    low = width_mask(low_width);
    reference_low = ts_ref & low;
    reference_inverse = ~reference_low & low;
    total = (LSB_W + 2)'(sn_masked) + (LSB_W + 2)'(dts & low) + (LSB_W + 2)'(sn_add);
    shifted       = (LSB_W + 2)'(sn_masked) + (LSB_W + 2)'(dts & low) +
        (LSB_W + 2)'(reference_inverse) + (LSB_W + 2)'(sn_add_next);
    below = total[low_width] == shifted[low_width];
    negative = shifted[low_width-1];
    high = ts_ref >> low_width;
    if (!negative && below) begin
      high_next = high + 1'b1;
    end else if (negative && !below) begin
      high_next = high - 1'b1;
    end else begin
      high_next = high;
    end
    return ((high_next << low_width) | (lsb_value_t'(total) & low)) & width_mask(width);
  endfunction

  // per-packet constants of a candidate set
  function automatic decomp_decode_key_t decode_prepare(
      input int unsigned sn_width, input int unsigned ts_width, input logic [K_SN_W-1:0] k_sn,
      input logic [OFFSET_P_W-1:0] p_sn, input logic [SN_W-1:0] sn, input logic [K_TS_W-1:0] k_ts,
      input logic [OFFSET_P_W-1:0] p_ts, input logic [TS_W-1:0] ts_scaled, input logic carries_ts,
      input logic carries_ip_id, input logic [SN_W-1:0] ip_id);
    decomp_decode_key_t key;
    lsb_value_t         sn_field;
    sn_field = width_mask(sn_width);
    key.sn = lsb_prepare(sn_width, K_TS_W'(k_sn), p_sn, lsb_value_t'(sn));
    key.ts =
        lsb_prepare(ts_width, carries_ts ? k_ts : K_TS_W'(ts_width), p_ts, lsb_value_t'(ts_scaled));
    key.carries_ts = carries_ts;
    key.carries_ip_id = carries_ip_id;
    for (int unsigned index = 0; index < LSB_HIGH_ADDS; index++) begin
      key.did_add[index] = SN_W'((lsb_value_t'(ip_id) - key.sn.high_add[index]) & sn_field);
      key.implied_add[index] = (SN_W + 1)'(key.sn.high_add[index]) + 1'b1;
      for (int unsigned select = 0; select < LSB_SELECTS; select++) begin
        key.dts_add[select][index] =
            SN_W'((key.ts.high_add[select] - key.sn.high_add[index]) & sn_field);
      end
    end
    return key;
  endfunction

  // the record's fields at the standard widths; IR and IR-DYN decode as sent
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decomp_decode_key_t fields_decode_key(input decomp_fields_t fields);
    return decode_prepare(
        SN_W,
        TS_W,
        fields.k_sn,
        fields.p_sn,
        fields.sn,
        fields.k_ts,
        fields.p_ts,
        fields.ts_scaled,
        fields.carries_ts,
        fields.carries_ip_id,
        fields.ip_id
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
