package pmap_compress_ref_pkg;
  import pmap_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int KIND_IP = 0;
  localparam int KIND_UDP = 1;
  localparam int KIND_RTP = 2;
  localparam int TYPE_COMPRESSED = 0;
  localparam int TYPE_IR_DYN = 1;
  localparam int TYPE_IR = 2;
  localparam int CRC_INDEX_8 = 2;
  localparam int CRC_INDEX_32 = 3;
  localparam int CRC_WIDTH[4] = '{3, 7, 8, 32};

  // an IPv6 UDP-RTP IR or IR-DYN
  localparam int LONGEST_IMAGE_BYTES = 71;

  // table entries as the testbench chose them
  typedef struct {
    int kind;
    bit ipv6;
    int loss_window;
    int failure_limit;
    int refresh_packets;
    int refresh_time;
    int timeout;
    int stride;
    int max_header;
    int max_packet;
    int ir_format;
    int ir_dyn_format;
    int format_mask;
    int min_sn;
    int min_ts;
  } ref_profile_t;

  typedef struct {
    int packet_type;
    int crc_index;
    bit carries_length;
    bit carries_marker;
    bit carries_ip_id;
    int k_sn;
    int k_ts;
    int p_sn;
    int p_ts;
  } ref_format_t;

  typedef struct {
    logic [31:0] polynomial;
    logic [31:0] initial_value;
    logic [31:0] final_xor;
    bit          reflect_in;
    bit          reflect_out;
  } ref_crc_t;

  // table words, laid out as the register map gives them
  function automatic profile_raw_t profile_word(ref_profile_t profile);
    logic [PROFILE_WORDS-1:0][31:0] words;
    words = '0;
    words[0][1:0] = 2'(profile.kind);
    words[0][2] = profile.ipv6;
    words[0][12:8] = 5'(profile.loss_window);
    words[0][19:16] = 4'(profile.failure_limit);
    words[1][15:0] = 16'(profile.refresh_packets);
    words[1][31:16] = 16'(profile.refresh_time);
    words[2][14:0] = 15'(profile.timeout);
    words[2][31:16] = 16'(profile.stride);
    words[3][7:0] = 8'(profile.max_header);
    words[3][31:16] = 16'(profile.max_packet);
    words[4][3:0] = 4'(profile.ir_format);
    words[4][7:4] = 4'(profile.ir_dyn_format);
    words[4][31:16] = 16'(profile.format_mask);
    words[5][4:0] = 5'(profile.min_sn);
    words[5][12:8] = 5'(profile.min_ts);
    return profile_raw_t'(words);
  endfunction

  function automatic format_raw_t format_word(ref_format_t entry);
    logic [FORMAT_WORDS-1:0][31:0] words;
    words = '0;
    words[0][1:0] = 2'(entry.packet_type);
    words[0][3:2] = 2'(entry.crc_index);
    words[0][4] = entry.carries_length;
    words[0][5] = entry.carries_marker;
    words[0][6] = entry.carries_ip_id;
    words[0][12:8] = 5'(entry.k_sn);
    words[0][21:16] = 6'(entry.k_ts);
    words[1][7:0] = 8'(entry.p_sn);
    words[1][15:8] = 8'(entry.p_ts);
    return format_raw_t'(words);
  endfunction

  function automatic crc_reg_raw_t crc_word(ref_crc_t setting);
    logic [CRC_REG_WORDS-1:0][31:0] words;
    words = '0;
    words[0] = setting.polynomial;
    words[1] = setting.initial_value;
    words[2] = setting.final_xor;
    words[3][0] = setting.reflect_in;
    words[3][1] = setting.reflect_out;
    return crc_reg_raw_t'(words);
  endfunction

  // the specification's algorithm, one message bit at a time
  function automatic logic [31:0] crc_bitwise(int width, ref_crc_t setting, bytes_t message);
    logic [31:0] mask;
    logic [31:0] register;
    logic [31:0] result;
    bit          feedback;
    bit          message_bit;
    mask = (width == 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
    register = setting.initial_value & mask;
    foreach (message[index]) begin
      for (int step = 0; step < 8; step++) begin
        message_bit = setting.reflect_in ? message[index][step] : message[index][7-step];
        feedback = register[width-1] ^ message_bit;
        register = (register << 1) & mask;
        if (feedback) register = register ^ (setting.polynomial & mask);
      end
    end
    result = register;
    if (setting.reflect_out) begin
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        result[bit_index] = register[width-1-bit_index];
      end
    end
    return (result ^ setting.final_xor) & mask;
  endfunction

  // byte strings
  function automatic void push8(ref bytes_t bytes, input logic [7:0] value);
    bytes.push_back(value);
  endfunction

  function automatic void push16(ref bytes_t bytes, input logic [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref bytes_t bytes, input logic [31:0] value);
    push16(bytes, value[31:16]);
    push16(bytes, value[15:0]);
  endfunction

  // a bit string, first bit first, packed into bytes with zeros at the end
  function automatic void push_bits(ref bit bits[$], input logic [31:0] value, input int width);
    for (int index = width - 1; index >= 0; index--) bits.push_back(value[index]);
  endfunction

  function automatic void bits_to_bytes(ref bytes_t bytes, input bit bits[$]);
    logic [7:0] value;
    int count;
    count = (bits.size() + 7) / 8;
    for (int byte_index = 0; byte_index < count; byte_index++) begin
      value = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (8 * byte_index + bit_index < bits.size()) begin
          value[7-bit_index] = bits[8*byte_index+bit_index];
        end
      end
      bytes.push_back(value);
    end
  endfunction

  function automatic int region_bytes(int kind, bit ipv6);
    return (ipv6 ? 40 : 20) + ((kind == KIND_UDP || kind == KIND_RTP) ? 8 : 0) +
        ((kind == KIND_RTP) ? 12 : 0);
  endfunction

  // each reference reads only the fields its rule names
  /* verilator lint_off UNUSEDSIGNAL */

  // IPv4 header checksum over the fields the header vector holds
  function automatic logic [15:0] ipv4_checksum(phv_ip_t ip, bit include_checksum);
    logic [31:0] sum;
    logic [15:0] words[10];
    words[0] = {4'd4, ip.ihl, ip.tos};
    words[1] = ip.length;
    words[2] = ip.ip_id;
    words[3] = {ip.flags, ip.fragment};
    words[4] = {ip.ttl, ip.protocol};
    words[5] = include_checksum ? ip.checksum : 16'd0;
    words[6] = ip.src_addr[31:16];
    words[7] = ip.src_addr[15:0];
    words[8] = ip.dst_addr[31:16];
    words[9] = ip.dst_addr[15:0];
    sum = 0;
    foreach (words[index]) sum += 32'(words[index]);
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return ~sum[15:0];
  endfunction

  // IPv6 next header values that start an extension header
  function automatic bit extension_header(logic [7:0] next_header);
    return next_header inside {8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140,
                               8'd253, 8'd254};
  endfunction

  // an IPv6 profile whose packet's IPv6 header is followed by an extension header
  function automatic bit packet_extension(ref_profile_t profile, phv_t phv);
    return profile.ipv6 && phv.ip_valid && phv.ip.version6 && extension_header(phv.ip.protocol);
  endfunction

  // profile fit, with the layers required back to back from the IP header
  function automatic bit packet_fits(ref_profile_t profile, phv_t phv);
    int ip_length;
    if (!phv.ip_valid || (phv.ip.version6 != profile.ipv6)) return 0;
    if (!profile.ipv6) begin
      if (phv.ip.ihl != 5) return 0;
      if (ipv4_checksum(phv.ip, 1) != 16'd0) return 0;
      if (phv.ip.flags[2] || phv.ip.flags[0] || (phv.ip.fragment != 0)) return 0;
    end
    ip_length = profile.ipv6 ? 40 : 20;
    if (profile.kind == KIND_UDP || profile.kind == KIND_RTP) begin
      if (!phv.udp_valid) return 0;
      if (int'(phv.udp_offset) != int'(phv.ip_offset) + ip_length) return 0;
      if (profile.ipv6 ? (phv.udp.length != phv.ip.length) :
          (phv.udp.length != 16'(phv.ip.length - 16'd20)))
        return 0;
    end
    if (profile.kind == KIND_RTP) begin
      if (!phv.rtp_valid) return 0;
      if (int'(phv.rtp_offset) != int'(phv.udp_offset) + 8) return 0;
      if ((phv.rtp.version != 2) || phv.rtp.extension || (phv.rtp.csrc_count != 0)) return 0;
    end
    return 1;
  endfunction

  function automatic bit full_header_valid(ref_format_t entry, int expected_type);
    return (entry.packet_type == expected_type) &&
        (entry.crc_index == CRC_INDEX_8 || entry.crc_index == CRC_INDEX_32);
  endfunction

  function automatic bit compressed_valid(ref_format_t entry);
    return (entry.packet_type == TYPE_COMPRESSED) && (entry.k_sn >= 1) && (entry.k_sn <= 16) &&
        ((entry.k_ts >= 0 && entry.k_ts <= 16) || entry.k_ts == 32);
  endfunction

  // the fields of one packet that every header and image is built from
  typedef struct {
    int           kind;
    bit           ipv6;
    logic [14:0]  cid;
    logic [7:0]   protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [19:0]  flow_label;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [31:0]  ssrc;
    logic [7:0]   tos;
    logic [7:0]   ttl;
    bit           df;
    bit           checksum_present;
    bit           padding;
    logic [6:0]   payload_type;
    bit           marker;
    logic [15:0]  stride;
    logic [31:0]  residue;
    logic [15:0]  sn;
    logic [15:0]  dts;
    logic [15:0]  did;
    logic [31:0]  ts_scaled;
    logic [15:0]  ip_id;
    logic [15:0]  ip_length;
    logic [15:0]  udp_checksum;
    logic [1:0]   mode;
    logic [3:0]   incarnation;
  } ref_fields_t;

  // CRC image in the specification's order
  function automatic bytes_t crc_image(ref_fields_t fields, bit carries_ts, bit carries_length,
                                       bit carries_mode);
    bytes_t image;
    bit udp_kind;
    bit rtp;
    udp_kind = fields.kind == KIND_UDP || fields.kind == KIND_RTP;
    rtp = fields.kind == KIND_RTP;
    push8(image, {2'(fields.kind), fields.ipv6, 5'd0});
    push8(image, fields.protocol);
    if (fields.ipv6) begin
      for (int index = 15; index >= 0; index--) push8(image, fields.src_addr[8*index+:8]);
      for (int index = 15; index >= 0; index--) push8(image, fields.dst_addr[8*index+:8]);
      push8(image, {4'd0, fields.flow_label[19:16]});
      push16(image, fields.flow_label[15:0]);
    end else begin
      push32(image, fields.src_addr[31:0]);
      push32(image, fields.dst_addr[31:0]);
    end
    if (udp_kind) begin
      push16(image, fields.src_port);
      push16(image, fields.dst_port);
    end
    if (rtp) begin
      push32(image, fields.ssrc);
      push8(image, {7'd0, fields.marker});
    end
    push16(image, fields.sn);
    push16(image, fields.dts);
    push16(image, fields.did);
    if (carries_ts) push32(image, fields.ts_scaled);
    if (carries_length) push16(image, fields.ip_length);
    if (carries_mode) push8(image, {2'd0, fields.mode, fields.incarnation});
    push16(image, (udp_kind && fields.checksum_present) ? fields.udp_checksum : 16'd0);
    push32(image, rtp ? fields.residue : 32'd0);
    push16(image, rtp ? fields.stride : 16'd0);
    push8(image, rtp ? {1'b0, fields.payload_type} : 8'd0);
    push8(image, fields.tos);
    push8(image, fields.ttl);
    push8(image, {5'd0, fields.padding, fields.checksum_present, fields.df});
    return image;
  endfunction

  // byte 2 bits 5:4 hold the marker and a zero, or an IR's mode
  function automatic void common_bytes(ref bytes_t header, input ref_fields_t fields,
                                       input int packet_type, input logic [1:0] flags,
                                       input int format_index);
    push8(header, {1'b1, fields.cid[14:8]});
    push8(header, fields.cid[7:0]);
    push8(header, {2'(packet_type), flags, 4'(format_index)});
  endfunction

  // IR prefix: common bytes, kind byte, SN, stride, TS_scaled, CRC
  function automatic bytes_t ir_header(ref_fields_t fields, int format_index, int crc_index,
                                       logic [31:0] crc);
    bytes_t header;
    bit rtp;
    rtp = fields.kind == KIND_RTP;
    common_bytes(header, fields, TYPE_IR, fields.mode, format_index);
    push8(header, {2'(fields.kind), fields.ipv6, 1'b0, fields.incarnation});
    push16(header, fields.sn);
    push16(header, rtp ? fields.stride : 16'd0);
    push32(header, rtp ? fields.ts_scaled : 32'd0);
    if (crc_index == CRC_INDEX_32) begin
      push32(header, crc);
    end else begin
      push16(header, 16'd0);
      push8(header, 8'd0);
      push8(header, crc[7:0]);
    end
    return header;
  endfunction

  function automatic bytes_t ir_dyn_header(ref_fields_t fields, int format_index, int crc_index,
                                           logic [31:0] crc);
    bytes_t header;
    bit rtp;
    rtp = fields.kind == KIND_RTP;
    common_bytes(header, fields, TYPE_IR_DYN, {fields.marker, 1'b0}, format_index);
    push8(header, {
          2'(fields.kind), fields.ipv6, fields.checksum_present, fields.padding, fields.df, 2'd0});
    push8(header, fields.tos);
    push8(header, fields.ttl);
    push8(header, {1'b0, fields.payload_type});
    push8(header, {2'd0, fields.mode, fields.incarnation});
    push16(header, fields.sn);
    push16(header, fields.ipv6 ? 16'd0 : fields.ip_id);
    push16(header, rtp ? fields.stride : 16'd0);
    push32(header, rtp ? fields.ts_scaled : 32'd0);
    push32(header, rtp ? fields.residue : 32'd0);
    push16(header, fields.ip_length);
    if (fields.checksum_present) push16(header, fields.udp_checksum);
    if (crc_index == CRC_INDEX_32) push32(header, crc);
    else push8(header, crc[7:0]);
    return header;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bytes_t compressed_header(ref_fields_t fields, int format_index,
                                               ref_format_t entry, logic [31:0] crc);
    bytes_t header;
    bit bits[$];
    common_bytes(header, fields, TYPE_COMPRESSED, {entry.carries_marker && fields.marker, 1'b0},
                 format_index);
    push_bits(bits, 32'(fields.sn), entry.k_sn);
    if (entry.k_ts > 0) push_bits(bits, fields.ts_scaled, entry.k_ts);
    if (entry.carries_ip_id) push_bits(bits, 32'(fields.ip_id), 16);
    push_bits(bits, crc, CRC_WIDTH[entry.crc_index]);
    bits_to_bytes(header, bits);
    if (entry.carries_length) push16(header, fields.ip_length);
    if (fields.checksum_present) push16(header, fields.udp_checksum);
    return header;
  endfunction

  function automatic int compressed_length(ref_format_t entry, bit checksum_present);
    int field_bits;
    field_bits = entry.k_sn + entry.k_ts + (entry.carries_ip_id ? 16 : 0) +
        CRC_WIDTH[entry.crc_index];
    return 3 + (field_bits + 7) / 8 + (entry.carries_length ? 2 : 0) + (checksum_present ? 2 : 0);
  endfunction

  function automatic int ir_dyn_length(int crc_index, bit checksum_present);
    return 24 + (checksum_present ? 2 : 0) + ((crc_index == CRC_INDEX_32) ? 4 : 1);
  endfunction

  // more egress beats than reserved, for a frame whose length is known
  function automatic bit grows_past(bit length_known, int frame_length, int replaced, int inserted,
                                    int reserved_beats);
    int new_length;
    if (!length_known) return 0;
    new_length = frame_length - replaced + inserted;
    return (new_length + 63) / 64 > reserved_beats;
  endfunction

endpackage
