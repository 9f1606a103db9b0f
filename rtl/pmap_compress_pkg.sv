package pmap_compress_pkg;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;

  // field widths
  localparam int unsigned SN_W = 16;
  localparam int unsigned TS_W = 32;
  localparam int unsigned STRIDE_W = 16;
  localparam int unsigned RESIDUE_W = 16;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned RECIPROCAL_W = 32;
  localparam int unsigned DIVIDE_STEPS = RECIPROCAL_W + 1;
  localparam int unsigned DIVIDE_STEP_W = $clog2(DIVIDE_STEPS + 1);
  localparam int unsigned MIN_WIDTH_W = 5;
  localparam int unsigned LOSS_WINDOW_W = 5;
  localparam int unsigned K_SN_MAX = 16;
  localparam int unsigned K_TS_MAX_PART = 16;
  localparam int unsigned K_TS_WHOLE = 32;
  localparam int unsigned IP_ID_BITS = 16;

  // header regions
  localparam int unsigned IPV4_BYTES = 20;
  localparam int unsigned IPV6_BYTES = 40;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned RTP_BYTES = 12;
  localparam logic [3:0] IPV4_VERSION = 4'd4;
  localparam logic [3:0] IPV4_IHL = 4'd5;
  localparam logic [1:0] RTP_VERSION = 2'd2;
  localparam int unsigned IPV4_DF_BIT = 1;
  localparam int unsigned IPV4_MF_BIT = 0;
  localparam int unsigned IPV4_RESERVED_BIT = 2;
  localparam int unsigned CHECKSUM_WORDS = IPV4_BYTES / 2;
  localparam int unsigned CHECKSUM_SUM_W = 20;
  localparam logic [15:0] CHECKSUM_GOOD = 16'hFFFF;

  // compressed header layout
  localparam int unsigned COMMON_BYTES = 3;
  localparam int unsigned LENGTH_FIELD_BYTES = 2;
  localparam int unsigned CHECKSUM_FIELD_BYTES = 2;
  localparam int unsigned FIELD_BITS = 128;
  localparam int unsigned HEADER_BITS = COMP_HDR_BYTES * 8;
  localparam int unsigned HEADER_SHIFT_W = $clog2(HEADER_BITS + 1);
  localparam int unsigned FIELD_COUNT_W = $clog2(FIELD_BITS + 1);
  localparam int unsigned COMP_LENGTH_W = 7;
  localparam int unsigned IR_PREFIX_BYTES = 16;
  localparam int unsigned IR_SN_BYTE = 4;
  localparam int unsigned IR_STRIDE_BYTE = 6;
  localparam int unsigned IR_TS_BYTE = 8;
  localparam int unsigned IR_CRC_END_BYTE = 16;
  localparam int unsigned DYN_TOS_BYTE = 4;
  localparam int unsigned DYN_TTL_BYTE = 5;
  localparam int unsigned DYN_PT_BYTE = 6;
  localparam int unsigned DYN_SN_BYTE = 8;
  localparam int unsigned DYN_IP_ID_BYTE = 10;
  localparam int unsigned DYN_STRIDE_BYTE = 12;
  localparam int unsigned DYN_TS_BYTE = 14;
  localparam int unsigned DYN_RESIDUE_BYTE = 18;
  localparam int unsigned DYN_MODE_BYTE = 7;
  localparam int unsigned DYN_LENGTH_BYTE = 22;
  localparam int unsigned DYN_CHECKSUM_BYTE = 24;
  localparam int unsigned DYN_FIXED_BYTES = 24;
  localparam int unsigned CRC8_BYTES = 1;
  localparam int unsigned CRC32_BYTES = 4;

  // shaping
  localparam int unsigned ROOM_W = 16;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef enum logic [1:0] {
    COMP_KIND_IP      = 2'd0,
    COMP_KIND_UDP     = 2'd1,
    COMP_KIND_RTP     = 2'd2,
    COMP_KIND_INVALID = 2'd3
  } comp_kind_e;

  typedef enum logic [1:0] {
    COMP_TYPE_COMPRESSED = 2'd0,
    COMP_TYPE_IR_DYN     = 2'd1,
    COMP_TYPE_IR         = 2'd2,
    COMP_TYPE_UNUSED     = 2'd3
  } comp_type_e;

  typedef enum logic [1:0] {
    COMP_STATE_NONE     = 2'd0,
    COMP_STATE_STATIC   = 2'd1,
    COMP_STATE_FULL     = 2'd2,
    COMP_STATE_RESERVED = 2'd3
  } comp_state_e;

  typedef logic [FORMATS-1:0] format_set_t;
  typedef logic signed [ROOM_W-1:0] room_t;

  // per (kind, IP version) fit of one packet, index {kind, ipv6}
  localparam int unsigned FIT_KINDS = 3;
  localparam int unsigned FIT_CASES = FIT_KINDS * 2;
  typedef logic [FIT_CASES-1:0] fit_set_t;

  // profile fields the compressor reads
  typedef struct packed {
    comp_kind_e               kind;
    logic                     ipv6;
    logic [LOSS_WINDOW_W-1:0] loss_window;
    logic [STRIDE_W-1:0]      stride;
    logic [FORMAT_W-1:0]      ir_format;
    logic [FORMAT_W-1:0]      ir_dyn_format;
    format_set_t              format_mask;
    logic [MIN_WIDTH_W-1:0]   min_sn;
    logic [MIN_WIDTH_W-1:0]   min_ts;
  } comp_profile_t;

  // reciprocal of stride': unit when stride' is one, else floor(2^32 / stride')
  typedef struct packed {
    logic                    unit;
    logic [RECIPROCAL_W-1:0] multiplier;
  } comp_reciprocal_t;

  // dynamic fields of a packet (stride and residue travel separately)
  typedef struct packed {
    logic [7:0] tos;
    logic [7:0] ttl;
    logic       df;
    logic       checksum_present;
    logic       padding;
    logic [6:0] payload_type;
  } comp_dynamic_t;

  // handed to the context engine at S23
  typedef struct packed {
    logic                 valid;
    comp_kind_e           kind;
    logic                 ipv6;
    logic [SN_W-1:0]      sn;
    logic [TS_W-1:0]      ts_scaled;
    logic [RESIDUE_W-1:0] residue;
    logic [OFFSET_W-1:0]  dts;
    logic [OFFSET_W-1:0]  did;
    logic [15:0]          ip_id;
    comp_dynamic_t        dynamic;
    logic                 marker;
    logic                 lengths_inferable;
    format_set_t          format_eligible;
    format_set_t          format_offsets;
    logic                 growth_ir;
    logic                 growth_ir_dyn;
    format_set_t          growth_format;
  } ctx_comp_prep_t;

  // handed back by the context engine at S25
  typedef struct packed {
    logic                        valid;
    comp_state_e                 state;
    comp_type_e                  packet_type;
    logic [FORMAT_W-1:0]         format;
    logic [SN_W-1:0]             sn;
    logic [OFFSET_W-1:0]         did;
    fb_mode_e                    mode;
    logic [FB_INCARNATION_W-1:0] incarnation;
  } ctx_comp_result_t;

  // what the packing needs besides the loop result, the control and the header vector
  typedef struct packed {
    logic                fit;
    logic                extension;
    tag_t                tag;
    ctx_comp_prep_t      prep;
    logic [STRIDE_W-1:0] stride;
    logic [FORMAT_W-1:0] ir_format;
    logic [FORMAT_W-1:0] ir_dyn_format;
    crc_select_e         ir_crc;
    crc_select_e         ir_dyn_crc;
    logic [6:0]          region_bytes;
    logic                length_known;
    room_t               room_insert;
    room_t               room_replace;
  } comp_side_t;

  // reserved and unused entry bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic comp_profile_t profile_fields(input profile_raw_t raw);
    comp_profile_t profile;
    profile.kind          = comp_kind_e'(raw[1:0]);
    profile.ipv6          = raw[2];
    profile.loss_window   = raw[8+:LOSS_WINDOW_W];
    profile.stride        = raw[2*32+16+:STRIDE_W];
    profile.ir_format     = raw[4*32+:FORMAT_W];
    profile.ir_dyn_format = raw[4*32+4+:FORMAT_W];
    profile.format_mask   = raw[4*32+16+:FORMATS];
    profile.min_sn        = raw[5*32+:MIN_WIDTH_W];
    profile.min_ts        = raw[5*32+8+:MIN_WIDTH_W];
    return profile;
  endfunction

  function automatic logic [STRIDE_W-1:0] profile_stride(input profile_raw_t raw);
    return raw[2*32+16+:STRIDE_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [5:0] crc_bits(input crc_select_e select);
    case (select)
      CRC_SELECT_3:  return 6'd3;
      CRC_SELECT_7:  return 6'd7;
      CRC_SELECT_8:  return 6'd8;
      CRC_SELECT_32: return 6'd32;
      default:       return 6'd0;
    endcase
  endfunction

  // each test reads only the entry fields it names
  /* verilator lint_off UNUSEDSIGNAL */

  // an IR or IR-DYN entry of a valid profile
  function automatic logic full_header_entry(input format_entry_t entry,
                                             input format_type_e expected);
    return (entry.packet_type == expected) &&
        ((entry.crc_select == CRC_SELECT_8) || (entry.crc_select == CRC_SELECT_32));
  endfunction

  function automatic logic compressed_entry(input format_entry_t entry);
    return (entry.packet_type == FORMAT_COMPRESSED) && (entry.k_sn != '0) &&
        (entry.k_sn <= K_SN_W'(K_SN_MAX)) &&
        ((entry.k_ts <= K_TS_W'(K_TS_MAX_PART)) || (entry.k_ts == K_TS_W'(K_TS_WHOLE)));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [6:0] region_length(input comp_kind_e kind, input logic ipv6);
    int unsigned length;
    length = ipv6 ? IPV6_BYTES : IPV4_BYTES;
    if ((kind == COMP_KIND_UDP) || (kind == COMP_KIND_RTP)) begin
      length += UDP_BYTES;
    end
    if (kind == COMP_KIND_RTP) begin
      length += RTP_BYTES;
    end
    return 7'(length);
  endfunction

  function automatic int unsigned fit_index(input comp_kind_e kind, input logic ipv6);
    return 2 * unsigned'(kind) + 32'(ipv6);
  endfunction

  // next header values that start an IPv6 extension header
  function automatic logic ipv6_extension(input logic [7:0] next_header);
    case (next_header)
      8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] low_mask(input logic [K_TS_W-1:0] width);
    return (width >= 6'd32) ? '1 : ((32'd1 << width) - 32'd1);
  endfunction

  // CRC image
  localparam int unsigned SEQUENCE_BYTES = 6;
  localparam int unsigned TS_FIELD_BYTES = 4;
  localparam int unsigned MODE_FIELD_BYTES = 1;
  localparam int unsigned DYNAMIC_TAIL_BYTES = 10;
  localparam int unsigned TAIL_BYTES = SEQUENCE_BYTES + TS_FIELD_BYTES + LENGTH_FIELD_BYTES +
      MODE_FIELD_BYTES + CHECKSUM_FIELD_BYTES + DYNAMIC_TAIL_BYTES;
  typedef logic [TAIL_BYTES-1:0][7:0] tail_bytes_t;
  typedef logic [HEADER_BITS-1:0] header_bits_t;
  typedef logic [FIELD_BITS-1:0] field_bits_t;

  // sequence part, optional fields, checksum and dynamic tail
  typedef struct packed {
    logic [SN_W-1:0]             sn;
    logic [OFFSET_W-1:0]         dts;
    logic [OFFSET_W-1:0]         did;
    logic [TS_W-1:0]             ts_scaled;
    logic [15:0]                 ip_length;
    fb_mode_e                    mode;
    logic [FB_INCARNATION_W-1:0] incarnation;
    logic [15:0]                 udp_checksum;
    logic [RESIDUE_W-1:0]        residue;
    logic [STRIDE_W-1:0]         stride;
    comp_dynamic_t               dynamic;
    logic                        carries_ts;
    logic                        carries_length;
    logic                        carries_mode;
  } image_tail_t;

  // The caller zeroes the fields a kind does not have, and the checksum when it is absent.
  function automatic tail_bytes_t image_tail(input image_tail_t fields);
    tail_bytes_t tail;
    int unsigned at;
    tail = '0;
    tail[0] = fields.sn[15:8];
    tail[1] = fields.sn[7:0];
    tail[2] = fields.dts[15:8];
    tail[3] = fields.dts[7:0];
    tail[4] = fields.did[15:8];
    tail[5] = fields.did[7:0];
    at = SEQUENCE_BYTES;
    if (fields.carries_ts) begin
      for (int unsigned index = 0; index < 4; index++) begin
        tail[at+index] = fields.ts_scaled[8*(3-index)+:8];
      end
      at += TS_FIELD_BYTES;
    end
    if (fields.carries_length) begin
      tail[at]   = fields.ip_length[15:8];
      tail[at+1] = fields.ip_length[7:0];
      at += LENGTH_FIELD_BYTES;
    end
    if (fields.carries_mode) begin
      tail[at] = mode_byte(fields.mode, fields.incarnation);
      at += MODE_FIELD_BYTES;
    end
    tail[at]   = fields.udp_checksum[15:8];
    tail[at+1] = fields.udp_checksum[7:0];
    at += CHECKSUM_FIELD_BYTES;

    // dynamic tail
    tail[at] = '0;
    tail[at+1] = '0;
    tail[at+2] = fields.residue[15:8];
    tail[at+3] = fields.residue[7:0];
    tail[at+4] = fields.stride[15:8];
    tail[at+5] = fields.stride[7:0];
    tail[at+6] = {1'b0, fields.dynamic.payload_type};
    tail[at+7] = fields.dynamic.tos;
    tail[at+8] = fields.dynamic.ttl;
    tail[at+9] = {5'd0, fields.dynamic.padding, fields.dynamic.checksum_present, fields.dynamic.df};
    return tail;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned image_tail_length(input image_tail_t fields);
    return SEQUENCE_BYTES + (fields.carries_ts ? TS_FIELD_BYTES : 0) +
        (fields.carries_length ? LENGTH_FIELD_BYTES : 0) +
        (fields.carries_mode ? MODE_FIELD_BYTES : 0) + CHECKSUM_FIELD_BYTES + DYNAMIC_TAIL_BYTES;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // byte i of a header sits at bits HEADER_BITS - 1 - 8i down
  function automatic header_bits_t header_byte(input int unsigned index, input logic [7:0] value);
    return header_bits_t'(value) << (HEADER_BITS - 8 - 8 * index);
  endfunction

endpackage
