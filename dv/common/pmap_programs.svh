`ifndef PMAP_PROGRAMS_SVH
`define PMAP_PROGRAMS_SVH

// Parser states of the standard program. A carrier selects its program by its start state:
// UDP and RTP carriers start at PMAP_STATE_IP, IP-only carriers at PMAP_STATE_IP_ONLY and
// carriers that receive compressed headers at PMAP_STATE_COMP. PMAP_STATE_REJECT has no
// entry, so a header that reaches it ends as unmatched.
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_IP = 4'd0;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_IP_ONLY = 4'd1;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_L4 = 4'd2;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_UDP_PAYLOAD = 4'd3;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_COMP = 4'd4;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_STATE_REJECT = 4'd14;

localparam logic [7:0] PMAP_PROTOCOL_UDP = 8'd17;

localparam int unsigned PMAP_IPV6_HEADER_BYTES = 40;
localparam int unsigned PMAP_UDP_HEADER_BYTES = 8;
localparam int unsigned PMAP_RTP_HEADER_BYTES = 12;

// lookahead offsets inside a layer
localparam logic [5:0] PMAP_IPV4_PROTOCOL_BYTE = 6'd9;
localparam logic [5:0] PMAP_IPV6_NEXT_HEADER_BYTE = 6'd6;
localparam logic [5:0] PMAP_UDP_DST_PORT_BYTE = 6'd2;

typedef pmap_pkg::parser_entry_t [pmap_pkg::PARSER_ENTRIES-1:0] pmap_parser_bank_t;
typedef pmap_pkg::class_entry_t [pmap_pkg::CLASS_ENTRIES-1:0] pmap_class_bank_t;

function automatic pmap_pkg::parser_entry_t pmap_parser_entry(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
    input logic [pmap_pkg::PARSER_LOOKAHEAD_W-1:0] lookahead,
    input logic [pmap_pkg::PARSER_LOOKAHEAD_W-1:0] lookahead_mask, input pmap_pkg::layer_e layer,
    input pmap_pkg::len_mode_e length_mode, input logic [7:0] fixed_length,
    input logic [5:0] length_offset, input logic [pmap_pkg::PARSER_STATE_W-1:0] next_state,
    input logic [5:0] lookahead_offset, input logic done);
  pmap_pkg::parser_entry_t entry;
  entry                         = '0;
  entry.valid                   = 1'b1;
  entry.key.state               = state;
  entry.key.lookahead           = lookahead;
  entry.mask.state              = '1;
  entry.mask.lookahead          = lookahead_mask;
  entry.action.layer            = layer;
  entry.action.length_mode      = length_mode;
  entry.action.fixed_length     = fixed_length;
  entry.action.length_offset    = length_offset;
  entry.action.next_state       = next_state;
  entry.action.lookahead_offset = lookahead_offset;
  entry.action.done             = done;
  return entry;
endfunction

// IPv4 by its version nibble; the next lookahead holds the protocol in its upper byte
function automatic pmap_pkg::parser_entry_t pmap_parse_ipv4(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
    input logic [pmap_pkg::PARSER_STATE_W-1:0] next_state, input logic done);
  return pmap_parser_entry(
      state,
      16'h4000,
      16'hF000,
      pmap_pkg::LAYER_IPV4,
      pmap_pkg::LEN_IHL,
      8'd0,
      6'd0,
      next_state,
      PMAP_IPV4_PROTOCOL_BYTE,
      done
  );
endfunction

// IPv6 by its version nibble; the next lookahead holds the next header in its upper byte
function automatic pmap_pkg::parser_entry_t pmap_parse_ipv6(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
    input logic [pmap_pkg::PARSER_STATE_W-1:0] next_state, input logic done);
  return pmap_parser_entry(
      state,
      16'h6000,
      16'hF000,
      pmap_pkg::LAYER_IPV6,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_IPV6_HEADER_BYTES),
      6'd0,
      next_state,
      PMAP_IPV6_NEXT_HEADER_BYTE,
      done
  );
endfunction

// UDP after an IP layer; the next lookahead is the destination port
function automatic pmap_pkg::parser_entry_t pmap_parse_udp(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
    input logic [pmap_pkg::PARSER_STATE_W-1:0] next_state, input logic done);
  return pmap_parser_entry(
      state,
      {
        PMAP_PROTOCOL_UDP, 8'h00
      },
      16'hFF00,
      pmap_pkg::LAYER_UDP,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_UDP_HEADER_BYTES),
      6'd0,
      next_state,
      PMAP_UDP_DST_PORT_BYTE,
      done
  );
endfunction

// RTP on one UDP destination port, or on the aligned block of 2**wildcard_bits ports
function automatic pmap_pkg::parser_entry_t pmap_parse_rtp(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state, input logic [15:0] port,
    input int unsigned wildcard_bits);
  logic [15:0] mask;
  mask = 16'hFFFF << wildcard_bits;
  return pmap_parser_entry(
      state,
      port & mask,
      mask,
      pmap_pkg::LAYER_RTP,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_RTP_HEADER_BYTES),
      6'd0,
      pmap_pkg::PARSER_STATE_DONE,
      6'd0,
      1'b1
  );
endfunction

// Compressed header at the current offset. Its length depends on the format, so the layer
// takes none here and header_length stays at the layer start.
function automatic pmap_pkg::parser_entry_t pmap_parse_comp(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state);
  return pmap_parser_entry(
      state,
      16'h0000,
      16'h0000,
      pmap_pkg::LAYER_COMP,
      pmap_pkg::LEN_FIXED,
      8'd0,
      6'd0,
      pmap_pkg::PARSER_STATE_DONE,
      6'd0,
      1'b1
  );
endfunction

// catch-all that ends parsing after the previous layer
function automatic pmap_pkg::parser_entry_t pmap_parse_end(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state);
  return pmap_parser_entry(
      state,
      16'h0000,
      16'h0000,
      pmap_pkg::LAYER_NONE,
      pmap_pkg::LEN_FIXED,
      8'd0,
      6'd0,
      pmap_pkg::PARSER_STATE_DONE,
      6'd0,
      1'b1
  );
endfunction

// sends a matching header to the state without entries
function automatic pmap_pkg::parser_entry_t pmap_parse_reject(
    input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
    input logic [pmap_pkg::PARSER_LOOKAHEAD_W-1:0] lookahead,
    input logic [pmap_pkg::PARSER_LOOKAHEAD_W-1:0] lookahead_mask);
  return pmap_parser_entry(
      state,
      lookahead,
      lookahead_mask,
      pmap_pkg::LAYER_NONE,
      pmap_pkg::LEN_FIXED,
      8'd0,
      6'd0,
      PMAP_STATE_REJECT,
      6'd0,
      1'b0
  );
endfunction

// IPv4 or IPv6 by version nibble, IPv4 headers shorter than 20 bytes rejected
function automatic void pmap_program_ip(inout pmap_parser_bank_t bank, inout int unsigned index,
                                        input logic [pmap_pkg::PARSER_STATE_W-1:0] state,
                                        input logic [pmap_pkg::PARSER_STATE_W-1:0] next_state,
                                        input logic done);
  bank[index]   = pmap_parse_reject(state, 16'h4000, 16'hFC00);
  bank[index+1] = pmap_parse_reject(state, 16'h4400, 16'hFF00);
  bank[index+2] = pmap_parse_ipv4(state, next_state, done);
  bank[index+3] = pmap_parse_ipv6(state, next_state, done);
  index += 4;
endfunction

// IP-only carriers
function automatic void pmap_program_ip_only(inout pmap_parser_bank_t bank,
                                             inout int unsigned index);
  pmap_program_ip(bank, index, PMAP_STATE_IP_ONLY, pmap_pkg::PARSER_STATE_DONE, 1'b1);
endfunction

// IP, then UDP on protocol 17, then RTP on the given ports; other protocols and ports end
// the parse after the last layer found
function automatic void pmap_program_udp_rtp(inout pmap_parser_bank_t bank,
                                             inout int unsigned index, input logic [15:0] rtp_port,
                                             input int unsigned rtp_wildcard_bits);
  pmap_program_ip(bank, index, PMAP_STATE_IP, PMAP_STATE_L4, 1'b0);
  bank[index]   = pmap_parse_udp(PMAP_STATE_L4, PMAP_STATE_UDP_PAYLOAD, 1'b0);
  bank[index+1] = pmap_parse_end(PMAP_STATE_L4);
  bank[index+2] = pmap_parse_rtp(PMAP_STATE_UDP_PAYLOAD, rtp_port, rtp_wildcard_bits);
  bank[index+3] = pmap_parse_end(PMAP_STATE_UDP_PAYLOAD);
  index += 4;
endfunction

// compressed-header carriers
function automatic void pmap_program_comp(inout pmap_parser_bank_t bank, inout int unsigned index);
  bank[index] = pmap_parse_comp(PMAP_STATE_COMP);
  index += 1;
endfunction

// every program above in one bank (13 entries)
function automatic pmap_parser_bank_t pmap_program_standard(input logic [15:0] rtp_port,
                                                            input int unsigned rtp_wildcard_bits);
  pmap_parser_bank_t bank;
  int unsigned index;
  bank  = '0;
  index = 0;
  pmap_program_udp_rtp(bank, index, rtp_port, rtp_wildcard_bits);
  pmap_program_ip_only(bank, index);
  pmap_program_comp(bank, index);
  if (index > pmap_pkg::PARSER_ENTRIES) begin
    $fatal(1, "standard parse program needs %0d entries", index);
  end
  return bank;
endfunction

// States of the example program in the interface specification, where IPv4, IPv6 and compressed
// headers share the start state and an IR prefix leads back to it.
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_EXAMPLE_START = 4'd0;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_EXAMPLE_AFTER_IPV4 = 4'd1;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_EXAMPLE_AFTER_IPV6 = 4'd2;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_EXAMPLE_AFTER_UDP = 4'd3;
localparam logic [pmap_pkg::PARSER_STATE_W-1:0] PMAP_EXAMPLE_AFTER_COMP = 4'd4;

localparam logic [5:0] PMAP_IPV4_TTL_BYTE = 6'd8;
localparam logic [5:0] PMAP_COMP_TYPE_BYTE = 6'd2;
localparam int unsigned PMAP_IR_PREFIX_BYTES = 16;

function automatic pmap_parser_bank_t pmap_program_example(input logic [15:0] rtp_port);
  pmap_parser_bank_t bank;
  bank = '0;
  bank[0] = pmap_parser_entry(
      PMAP_EXAMPLE_START,
      16'h4000,
      16'hF000,
      pmap_pkg::LAYER_IPV4,
      pmap_pkg::LEN_IHL,
      8'd0,
      6'd0,
      PMAP_EXAMPLE_AFTER_IPV4,
      PMAP_IPV4_TTL_BYTE,
      1'b0
  );
  bank[1] = pmap_parser_entry(
      PMAP_EXAMPLE_START,
      16'h6000,
      16'hF000,
      pmap_pkg::LAYER_IPV6,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_IPV6_HEADER_BYTES),
      6'd0,
      PMAP_EXAMPLE_AFTER_IPV6,
      PMAP_IPV6_NEXT_HEADER_BYTE,
      1'b0
  );
  bank[2] = pmap_parser_entry(
      PMAP_EXAMPLE_START,
      16'h8000,
      16'h8000,
      pmap_pkg::LAYER_COMP,
      pmap_pkg::LEN_FIXED,
      8'd0,
      6'd0,
      PMAP_EXAMPLE_AFTER_COMP,
      PMAP_COMP_TYPE_BYTE,
      1'b0
  );
  bank[3] = pmap_parser_entry(
      PMAP_EXAMPLE_AFTER_IPV4,
      {
        8'h00, PMAP_PROTOCOL_UDP
      },
      16'h00FF,
      pmap_pkg::LAYER_UDP,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_UDP_HEADER_BYTES),
      6'd0,
      PMAP_EXAMPLE_AFTER_UDP,
      PMAP_UDP_DST_PORT_BYTE,
      1'b0
  );
  bank[4] = pmap_parse_end(PMAP_EXAMPLE_AFTER_IPV4);
  bank[5] = pmap_parse_udp(PMAP_EXAMPLE_AFTER_IPV6, PMAP_EXAMPLE_AFTER_UDP, 1'b0);
  bank[6] = pmap_parse_end(PMAP_EXAMPLE_AFTER_IPV6);
  bank[7] = pmap_parse_rtp(PMAP_EXAMPLE_AFTER_UDP, rtp_port, 0);
  bank[8] = pmap_parse_end(PMAP_EXAMPLE_AFTER_UDP);
  // an IR's type bits 7:6 are 2 and its original headers follow a 16-byte prefix
  bank[9] = pmap_parser_entry(
      PMAP_EXAMPLE_AFTER_COMP,
      16'h8000,
      16'hC000,
      pmap_pkg::LAYER_NONE,
      pmap_pkg::LEN_FIXED,
      8'(PMAP_IR_PREFIX_BYTES),
      6'd0,
      PMAP_EXAMPLE_START,
      6'(PMAP_IR_PREFIX_BYTES),
      1'b0
  );
  bank[10] = pmap_parse_end(PMAP_EXAMPLE_AFTER_COMP);
  return bank;
endfunction

function automatic pmap_pkg::carrier_entry_t pmap_carrier(
    input logic enable, input pmap_pkg::mode_e mode, input logic [pmap_pkg::PROFILE_W-1:0] profile,
    input logic [pmap_pkg::PARSER_STATE_W-1:0] parse_start, input logic [6:0] growth_bytes);
  pmap_pkg::carrier_entry_t carrier;
  carrier              = '0;
  carrier.enable       = enable;
  carrier.mode         = mode;
  carrier.profile      = profile;
  carrier.parse_start  = parse_start;
  carrier.growth_bytes = growth_bytes;
  return carrier;
endfunction

function automatic pmap_pkg::class_key_t pmap_class_key(
    input logic [pmap_pkg::CARRIER_W-1:0] carrier, input logic port, input logic direction,
    input logic ip_version6, input logic [7:0] protocol, input logic [15:0] src_port,
    input logic [15:0] dst_port, input logic [31:0] src_addr_low, input logic [31:0] dst_addr_low);
  pmap_pkg::class_key_t key;
  key.carrier      = carrier;
  key.port         = port;
  key.direction    = direction;
  key.ip_version6  = ip_version6;
  key.protocol     = protocol;
  key.src_port     = src_port;
  key.dst_port     = dst_port;
  key.src_addr_low = src_addr_low;
  key.dst_addr_low = dst_addr_low;
  return key;
endfunction

// a mask bit of one compares the key bit
function automatic pmap_pkg::class_entry_t pmap_class_entry(
    input pmap_pkg::class_key_t key, input pmap_pkg::class_key_t mask, input pmap_pkg::mode_e mode,
    input logic [pmap_pkg::PROFILE_W-1:0] profile);
  pmap_pkg::class_entry_t  entry;
  pmap_pkg::class_result_t result;
  result         = '0;
  result.valid   = 1'b1;
  result.mode    = mode;
  result.profile = profile;
  entry          = '0;
  entry.key      = (pmap_pkg::CLASS_KEY_WORDS * 32)'(key);
  entry.mask     = (pmap_pkg::CLASS_KEY_WORDS * 32)'(mask);
  entry.result   = 32'(result);
  return entry;
endfunction

// compressed header packet types and CRC width indices
localparam logic [1:0] PMAP_PACKET_COMPRESSED = 2'd0;
localparam logic [1:0] PMAP_PACKET_IR_DYN = 2'd1;
localparam logic [1:0] PMAP_PACKET_IR = 2'd2;

localparam logic [1:0] PMAP_CRC_3 = 2'd0;
localparam logic [1:0] PMAP_CRC_7 = 2'd1;
localparam logic [1:0] PMAP_CRC_8 = 2'd2;
localparam logic [1:0] PMAP_CRC_32 = 2'd3;

localparam logic [1:0] PMAP_KIND_IP_ONLY = 2'd0;
localparam logic [1:0] PMAP_KIND_UDP = 2'd1;
localparam logic [1:0] PMAP_KIND_UDP_RTP = 2'd2;

// profile entry fields in the order of their words
typedef struct {
  logic [1:0]  kind;
  logic        ipv6;
  logic [4:0]  loss_window;
  logic [3:0]  failure_limit;
  logic [15:0] refresh_packets;
  logic [15:0] refresh_time;
  logic [22:0] timeout;
  logic [15:0] stride;
  logic [7:0]  max_header;
  logic [15:0] max_packet;
  logic [3:0]  ir_format;
  logic [3:0]  ir_dyn_format;
  logic [15:0] format_mask;
  logic [4:0]  min_sn_width;
  logic [4:0]  min_ts_width;
} pmap_profile_t;

// format entry fields; IR and IR-DYN entries use only type and CRC
typedef struct {
  logic [1:0] packet_type;
  logic [1:0] crc;
  logic       length;
  logic       marker;
  logic       ip_id;
  logic [4:0] k_sn;
  logic [5:0] k_ts;
  logic [7:0] p_sn;
  logic [7:0] p_ts;
} pmap_format_t;

function automatic pmap_pkg::profile_raw_t pmap_profile_word(input pmap_profile_t profile);
  pmap_pkg::profile_raw_t raw;
  raw          = '0;
  raw[1:0]     = profile.kind;
  raw[2]       = profile.ipv6;
  raw[12:8]    = profile.loss_window;
  raw[19:16]   = profile.failure_limit;
  raw[47:32]   = profile.refresh_packets;
  raw[63:48]   = profile.refresh_time;
  raw[95:80]   = profile.stride;
  raw[103:96]  = profile.max_header;
  raw[127:112] = profile.max_packet;
  raw[131:128] = profile.ir_format;
  raw[135:132] = profile.ir_dyn_format;
  raw[159:144] = profile.format_mask;
  raw[164:160] = profile.min_sn_width;
  raw[172:168] = profile.min_ts_width;
  raw[214:192] = profile.timeout;
  return raw;
endfunction

// decompressor mode (0 U, 1 O, 2 R) and ACK interval, in profile word 2 beside the stride
function automatic pmap_pkg::profile_raw_t pmap_profile_feedback(
    input pmap_pkg::profile_raw_t raw, input logic [1:0] mode, input logic [7:0] ack_interval);
  raw[65:64] = mode;
  raw[79:72] = ack_interval;
  return raw;
endfunction

function automatic pmap_pkg::format_raw_t pmap_format_word(input pmap_format_t format);
  pmap_pkg::format_raw_t raw;
  raw        = '0;
  raw[1:0]   = format.packet_type;
  raw[3:2]   = format.crc;
  raw[4]     = format.length;
  raw[5]     = format.marker;
  raw[6]     = format.ip_id;
  raw[12:8]  = format.k_sn;
  raw[21:16] = format.k_ts;
  raw[39:32] = format.p_sn;
  raw[47:40] = format.p_ts;
  return raw;
endfunction

function automatic pmap_format_t pmap_header_format(input logic [1:0] packet_type,
                                                    input logic [1:0] crc);
  pmap_format_t format;
  format             = '{default: '0};
  format.packet_type = packet_type;
  format.crc         = crc;
  return format;
endfunction

// a compressed format for a sequence that only moves forward and a timestamp that may repeat
function automatic pmap_format_t pmap_compressed_format(
    input logic [4:0] k_sn, input logic [5:0] k_ts, input logic [1:0] crc, input logic marker,
    input logic ip_id, input logic length);
  pmap_format_t format;
  format             = '{default: '0};
  format.packet_type = PMAP_PACKET_COMPRESSED;
  format.crc         = crc;
  format.length      = length;
  format.marker      = marker;
  format.ip_id       = ip_id;
  format.k_sn        = k_sn;
  format.k_ts        = k_ts;
  format.p_sn        = 8'hFF;
  format.p_ts        = 8'h00;
  return format;
endfunction

// CRC registers with the example settings of each width (check values 0x6, 0x53, 0xD0 and
// 0xCBF43926 over "123456789"); the 32-bit setting equals zlib's crc32
function automatic pmap_pkg::crc_reg_raw_t pmap_crc_example(input logic [1:0] width);
  pmap_pkg::crc_reg_raw_t raw;
  raw = '0;
  case (width)
    PMAP_CRC_3:  raw[95:0] = {32'h0, 32'h7, 32'h3};
    PMAP_CRC_7:  raw[95:0] = {32'h0, 32'h7F, 32'h4F};
    PMAP_CRC_8:  raw[95:0] = {32'h0, 32'hFF, 32'h07};
    default:     raw[95:0] = {32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h04C1_1DB7};
  endcase
  raw[97:96] = 2'b11;
  return raw;
endfunction

`endif
