package pmap_model_fields_pkg;
  // integer arguments are used in part
  /* verilator lint_off UNUSEDSIGNAL */

  import pmap_pkg::*;
  import pmap_model_crc_pkg::*;

  localparam int KIND_IP_ONLY = 0;
  localparam int KIND_UDP = 1;
  localparam int KIND_RTP = 2;
  localparam int KIND_INVALID = 3;

  localparam int PACKET_COMPRESSED = 0;
  localparam int PACKET_IR_DYN = 1;
  localparam int PACKET_IR = 2;
  localparam int PACKET_UNUSED = 3;

  localparam int CONTEXT_NONE = 0;
  localparam int CONTEXT_STATIC = 1;
  localparam int CONTEXT_FULL = 2;

  localparam int IR_PREFIX_BYTES = 16;
  localparam int IR_DYN_FIXED_BYTES = 24;
  localparam int COMMON_BYTES = 3;
  localparam int CRC_INDEX_8 = 2;
  localparam int CRC_INDEX_32 = 3;
  localparam int FAILURE_COUNT_TOP = 255;
  localparam int FAILURE_COUNT_WRAP = 240;

  localparam int MODE_U = 0;
  localparam int MODE_O = 1;
  localparam int MODE_R = 2;
  localparam int UNACK_LIMIT = 16383;
  localparam int ACK_COUNT_TOP = 255;

  typedef logic [CTX_KEY_WORDS*32-1:0] key_word_t;
  typedef logic [pmap_model_pkg::STATE_WORDS*32-1:0] state_word_t;

  // epoch and expiry width of the build
`ifdef PMAP_PROOF
  localparam int EPOCH_BITS = 8;
`else
  localparam int EPOCH_BITS = 24;
`endif
  typedef bit [EPOCH_BITS-1:0] epoch_count_t;

  // hash polynomial of each way, normal form
  localparam logic [31:0] WAY_POLYNOMIAL[4] = '{
      32'h04C1_1DB7,
      32'h1EDC_6F41,
      32'h741B_8CD7,
      32'h8141_41AB
  };

  // key word bit positions
  localparam int KEY_EXPIRY = 13 * 32;
  localparam int KEY_PROFILE = 16;
  localparam int KEY_MODE = 19;
  localparam int KEY_KIND = 21;
  localparam int KEY_IPV6 = 23;
  localparam int KEY_CHECKSUM = 24;
  localparam int KEY_VALID = 31;
  localparam int KEY_CARRIER = 32;
  localparam int KEY_PROTOCOL = 40;
  localparam int KEY_CID = 48;
  localparam int KEY_SRC_PORT = 64;
  localparam int KEY_DST_PORT = 80;
  localparam int KEY_SSRC = 96;
  localparam int KEY_SRC_ADDR = 128;
  localparam int KEY_DST_ADDR = 256;
  localparam int KEY_FLOW_LABEL = 384;
  localparam int HASH_IMAGE_WORDS = 13;

  typedef struct {
    int          kind;
    bit          ipv6;
    int          loss_window;
    int          failure_limit;
    int          refresh_packets;
    int          refresh_time;
    int          timeout;
    bit [15:0]   stride;
    int          max_header;
    int          max_packet;
    int          ir_format;
    int          ir_dyn_format;
    bit [15:0]   format_mask;
    int          min_sn_width;
    int          min_ts_width;
    int          feedback_mode;
    int          ack_interval;
  } profile_t;

  typedef struct {
    int       packet_type;
    int       crc_index;
    bit       carries_length;
    bit       carries_marker;
    bit       carries_ip_id;
    int       k_sn;
    int       k_ts;
    bit [7:0] p_sn;
    bit [7:0] p_ts;
  } format_t;

  // the header fields of one packet, as either end sees them
  typedef struct {
    int         kind;
    bit         ipv6;
    bit [7:0]   protocol;
    bit [127:0] src_addr;
    bit [127:0] dst_addr;
    bit [19:0]  flow_label;
    bit [15:0]  src_port;
    bit [15:0]  dst_port;
    bit [31:0]  ssrc;
    bit         marker;
    bit [15:0]  sn;
    bit [31:0]  ts_scaled;
    bit [31:0]  residue;
    bit [15:0]  stride;
    bit [15:0]  dts;
    bit [15:0]  did;
    bit [15:0]  ip_id;
    bit [31:0]  timestamp;
    bit [15:0]  ip_length;
    bit [15:0]  udp_checksum;
    bit         checksum_present;
    bit [6:0]   payload_type;
    bit [7:0]   tos;
    bit [7:0]   ttl;
    bit         df;
    bit         padding;
    bit [1:0]   mode;
    bit [3:0]   incarnation;
  } fields_t;

  typedef struct {
    int        state;
    int        update_repeat;
    int        offset_repeat;
    int        block_count;
    bit        df;
    bit        padding;
    bit        checksum_present;
    bit [6:0]  payload_type;
    bit [15:0] refresh_count;
    bit [15:0] last_refresh;
    bit [15:0] sn_low;
    bit [15:0] sn_high;
    bit [15:0] sn_low_previous;
    bit [15:0] sn_high_previous;
    bit [31:0] ts_low;
    bit [31:0] ts_high;
    bit [31:0] ts_low_previous;
    bit [31:0] ts_high_previous;
    bit [15:0] dts;
    bit [15:0] did;
    bit [15:0] residue_or_sn;
    bit [7:0]  tos;
    bit [7:0]  ttl;
    int        mode;
    bit [3:0]  incarnation;
    bit [15:0] pending_sn;
    int        unacknowledged;
    bit [15:0] highest_sent;
  } compressor_state_t;

  typedef struct {
    int        state;
    int        failures;
    bit        df;
    bit        padding;
    bit        checksum_present;
    bit [6:0]  payload_type;
    bit [15:0] sn_ref;
    bit [15:0] sn_ref_previous;
    bit [31:0] ts_ref;
    bit [31:0] ts_ref_previous;
    bit [15:0] dts;
    bit [15:0] did;
    bit [15:0] dts_previous;
    bit [15:0] did_previous;
    bit [31:0] residue;
    bit [15:0] stride;
    bit [7:0]  tos;
    bit [7:0]  ttl;
    bit [1:0]  mode_seen;
    bit [3:0]  incarnation_seen;
    int        ack_count;
  } decompressor_state_t;

  // table words

  function automatic profile_t profile_from_words(logic [31:0] word[PROFILE_WORDS]);
    profile_t profile;
    profile.kind = int'(word[0][1:0]);
    profile.ipv6 = word[0][2];
    profile.loss_window = int'(word[0][12:8]);
    profile.failure_limit = int'(word[0][19:16]);
    profile.refresh_packets = int'(word[1][15:0]);
    profile.refresh_time = int'(word[1][31:16]);
    profile.timeout = int'(word[6][22:0]);
    profile.stride = word[2][31:16];
    profile.max_header = int'(word[3][7:0]);
    profile.max_packet = int'(word[3][31:16]);
    profile.ir_format = int'(word[4][3:0]);
    profile.ir_dyn_format = int'(word[4][7:4]);
    profile.format_mask = word[4][31:16];
    profile.min_sn_width = int'(word[5][4:0]);
    profile.min_ts_width = int'(word[5][12:8]);
    profile.feedback_mode = word[2][1:0] == 2'd3 ? MODE_U : int'(word[2][1:0]);
    profile.ack_interval = word[2][15:8] == 8'd0 ? 1 : int'(word[2][15:8]);
    return profile;
  endfunction

  function automatic format_t format_from_words(logic [31:0] word[FORMAT_WORDS]);
    format_t format;
    format.packet_type = int'(word[0][1:0]);
    format.crc_index = int'(word[0][3:2]);
    format.carries_length = word[0][4];
    format.carries_marker = word[0][5];
    format.carries_ip_id = word[0][6];
    format.k_sn = int'(word[0][12:8]);
    format.k_ts = int'(word[0][21:16]);
    format.p_sn = word[1][7:0];
    format.p_ts = word[1][15:8];
    return format;
  endfunction

  function automatic bit format_valid(format_t format);
    case (format.packet_type)
      PACKET_COMPRESSED:
      return format.k_sn >= 1 && format.k_sn <= 16 && (format.k_ts <= 16 || format.k_ts == 32);
      PACKET_IR_DYN, PACKET_IR:
      return format.crc_index == CRC_INDEX_8 || format.crc_index == CRC_INDEX_32;
      default: return 1'b0;
    endcase
  endfunction

  function automatic crc_setting_t crc_from_words(int index, logic [31:0] word[CRC_REG_WORDS]);
    crc_setting_t setting;
    setting.width = crc_width(index);
    setting.polynomial = word[0];
    setting.initial_value = word[1];
    setting.final_xor = word[2];
    setting.reflect_in = word[3][0];
    setting.reflect_out = word[3][1];
    return setting;
  endfunction

  function automatic int region_length(int kind, bit ipv6);
    return (ipv6 ? 40 : 20) + (kind == KIND_UDP || kind == KIND_RTP ? 8 : 0) +
        (kind == KIND_RTP ? 12 : 0);
  endfunction

  function automatic bit [31:0] stride_used(bit [15:0] stride);
    return stride == 0 ? 32'd1 : 32'(stride);
  endfunction

  // compressed header field size in bits before padding
  function automatic int format_bits(format_t format);
    return format.k_sn + format.k_ts + (format.carries_ip_id ? 16 : 0) +
        int'(crc_width(format.crc_index));
  endfunction

  // interpretation intervals

  function automatic bit [31:0] lsb_decode(bit [31:0] received, int k, bit [31:0] p,
                                           bit [31:0] reference, int n);
    bit [31:0] field_mask;
    bit [31:0] low_mask;
    bit [31:0] low_end;
    field_mask = n >= 32 ? 32'hFFFF_FFFF : (32'h1 << n) - 1;
    if (k >= n) return received & field_mask;
    low_mask = (32'h1 << k) - 1;
    low_end = (reference - p) & field_mask;
    return (low_end + ((received - low_end) & low_mask)) & field_mask;
  endfunction

  function automatic bit [31:0] sign_extend(bit [7:0] value);
    return {{24{value[7]}}, value};
  endfunction

  function automatic bit serial_above(bit [15:0] b, bit [15:0] a);
    return 16'(b - a) < 16'h8000;
  endfunction

  function automatic bit width_fits(bit [15:0] value, bit [15:0] low, bit [15:0] high, int k,
                                    bit [7:0] p);
    bit [15:0] a;
    bit [15:0] b;
    a = 16'(value - high + 16'(sign_extend(p)));
    b = 16'(value - low + 16'(sign_extend(p)));
    return a <= b && 32'(b) <= (32'h1 << k) - 1;
  endfunction

  function automatic bit serial_above_long(bit [31:0] b, bit [31:0] a);
    return 32'(b - a) < 32'h8000_0000;
  endfunction

  function automatic bit width_fits_long(bit [31:0] value, bit [31:0] low, bit [31:0] high, int k,
                                         bit [31:0] p);
    bit [31:0] a;
    bit [31:0] b;
    a = value - high + p;
    b = value - low + p;
    return a <= b && 64'(b) <= (64'h1 << k) - 1;
  endfunction

  // byte helpers

  function automatic void push_word(ref byte unsigned bytes[$], input bit [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void push_long(ref byte unsigned bytes[$], input bit [31:0] value);
    push_word(bytes, value[31:16]);
    push_word(bytes, value[15:0]);
  endfunction

  function automatic void push_address(ref byte unsigned bytes[$], input bit [127:0] address,
                                    input bit ipv6);
    for (int i = ipv6 ? 0 : 12; i < 16; i++) bytes.push_back(address[8*(15-i)+:8]);
  endfunction

  function automatic void push_bits(ref bit bits[$], input bit [31:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) bits.push_back(value[i]);
  endfunction

  function automatic bit [31:0] take_bits(byte unsigned bytes[$], int first_bit, int count);
    bit [31:0] value;
    value = '0;
    for (int i = 0; i < count; i++) begin
      int position;
      position = first_bit + i;
      value = {value[30:0], bytes[position/8][7-position%8]};
    end
    return value;
  endfunction

  function automatic bit [15:0] bytes_word(byte unsigned bytes[$], int index);
    return {bytes[index], bytes[index+1]};
  endfunction

  function automatic bit [31:0] bytes_long(byte unsigned bytes[$], int index);
    return {bytes_word(bytes, index), bytes_word(bytes, index + 2)};
  endfunction

  function automatic bit [15:0] ipv4_checksum(byte unsigned header[$]);
    bit [31:0] sum;
    sum = 0;
    for (int i = 0; i + 1 < header.size(); i += 2) sum += 32'(bytes_word(header, i));
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return ~sum[15:0];
  endfunction

  // CRC image of one packet's field values
  function automatic void crc_image(ref byte unsigned image[$], input fields_t f, input bit with_ts,
                                    input bit with_length, input bit with_mode = 1'b0);
    bit rtp;
    bit udp;
    rtp = f.kind == KIND_RTP;
    udp = f.kind == KIND_UDP || rtp;
    image.delete();
    image.push_back({2'(f.kind), f.ipv6, 5'b0});
    image.push_back(f.protocol);
    push_address(image, f.src_addr, f.ipv6);
    push_address(image, f.dst_addr, f.ipv6);
    if (f.ipv6) begin
      image.push_back({4'b0, f.flow_label[19:16]});
      push_word(image, f.flow_label[15:0]);
    end
    if (udp) begin
      push_word(image, f.src_port);
      push_word(image, f.dst_port);
    end
    if (rtp) begin
      push_long(image, f.ssrc);
      image.push_back({7'b0, f.marker});
    end
    push_word(image, f.sn);
    push_word(image, f.dts);
    push_word(image, f.did);
    // an IR or IR-DYN of any kind carries the four TS_scaled bytes, zero outside UDP-RTP
    if (with_ts) push_long(image, f.ts_scaled);
    if (with_length) push_word(image, f.ip_length);
    if (with_mode) image.push_back({2'b0, f.mode, f.incarnation});
    push_word(image, udp && f.checksum_present ? f.udp_checksum : 16'h0);

    // dynamic tail at fixed distances from the end
    push_long(image, rtp ? f.residue : 32'h0);
    push_word(image, rtp ? f.stride : 16'h0);
    image.push_back(rtp ? {1'b0, f.payload_type} : 8'h00);
    image.push_back(f.tos);
    image.push_back(f.ttl);
    image.push_back({5'b0, f.padding, f.checksum_present, f.df});
  endfunction

  // IP, UDP and RTP headers rebuilt from field values
  function automatic void build_headers(ref byte unsigned header[$], input fields_t f);
    byte unsigned ip[$];
    bit [15:0] payload_length;
    header.delete();
    if (f.ipv6) begin
      header.push_back({4'h6, f.tos[7:4]});
      header.push_back({f.tos[3:0], f.flow_label[19:16]});
      push_word(header, f.flow_label[15:0]);
      push_word(header, f.ip_length);
      header.push_back(f.protocol);
      header.push_back(f.ttl);
      push_address(header, f.src_addr, 1'b1);
      push_address(header, f.dst_addr, 1'b1);
      payload_length = f.ip_length;
    end else begin
      ip.push_back(8'h45);
      ip.push_back(f.tos);
      push_word(ip, f.ip_length);
      push_word(ip, f.ip_id);
      push_word(ip, {1'b0, f.df, 14'b0});
      ip.push_back(f.ttl);
      ip.push_back(f.protocol);
      push_word(ip, 16'h0);
      push_address(ip, f.src_addr, 1'b0);
      push_address(ip, f.dst_addr, 1'b0);
      {ip[10], ip[11]} = ipv4_checksum(ip);
      header = ip;
      payload_length = 16'(f.ip_length - 20);
    end
    if (f.kind == KIND_UDP || f.kind == KIND_RTP) begin
      push_word(header, f.src_port);
      push_word(header, f.dst_port);
      push_word(header, payload_length);
      push_word(header, f.checksum_present ? f.udp_checksum : 16'h0);
    end
    if (f.kind == KIND_RTP) begin
      header.push_back({2'd2, f.padding, 5'b0});
      header.push_back({f.marker, f.payload_type});
      push_word(header, f.sn);
      push_long(header, f.timestamp);
      push_long(header, f.ssrc);
    end
  endfunction

  // key words: build, match set and the hash image

  function automatic key_word_t key_of(fields_t f, mode_e mode, int profile, int carrier,
                                       bit [14:0] cid);
    key_word_t key;
    key = '0;
    key[KEY_PROFILE+:3] = 3'(profile);
    key[KEY_MODE+:2] = mode;
    key[KEY_KIND+:2] = 2'(f.kind);
    key[KEY_IPV6] = f.ipv6;
    key[KEY_CHECKSUM] = mode == MODE_DECOMPRESS && f.checksum_present;
    key[KEY_CARRIER+:8] = 8'(carrier);
    key[KEY_PROTOCOL+:8] = f.protocol;
    key[KEY_CID+:15] = cid;
    key[KEY_SRC_PORT+:16] = f.src_port;
    key[KEY_DST_PORT+:16] = f.dst_port;
    key[KEY_SSRC+:32] = f.ssrc;
    for (int i = 0; i < 4; i++) begin
      key[KEY_SRC_ADDR+32*i+:32] = f.src_addr[32*(3-i)+:32];
      key[KEY_DST_ADDR+32*i+:32] = f.dst_addr[32*(3-i)+:32];
    end
    key[KEY_FLOW_LABEL+:20] = f.flow_label;
    return key;
  endfunction

  function automatic key_word_t match_mask(key_word_t key);
    key_word_t mask;
    int kind;
    mask = '0;
    kind = int'(key[KEY_KIND+:2]);
    mask[KEY_MODE+:2] = '1;
    mask[KEY_CARRIER+:8] = '1;
    if (key[KEY_MODE+:2] == MODE_DECOMPRESS) begin
      mask[KEY_CID+:15] = '1;
      return mask;
    end
    mask[KEY_PROFILE+:3] = '1;
    mask[KEY_KIND+:2] = '1;
    mask[KEY_IPV6] = 1'b1;
    mask[KEY_PROTOCOL+:8] = '1;
    if (kind == KIND_UDP || kind == KIND_RTP) mask[KEY_SRC_PORT+:32] = '1;
    if (kind == KIND_RTP) mask[KEY_SSRC+:32] = '1;
    mask[KEY_SRC_ADDR+:256] = '1;
    if (key[KEY_IPV6]) mask[KEY_FLOW_LABEL+:20] = '1;
    return mask;
  endfunction

  function automatic void hash_image(key_word_t key, ref byte unsigned message[$]);
    key_word_t image;
    image = key & match_mask(key);
    message.delete();
    for (int w = 0; w < HASH_IMAGE_WORDS; w++) push_long(message, image[32*w+:32]);
  endfunction

  function automatic logic [31:0] way_hash(key_word_t key, int way);
    byte unsigned message[$];
    hash_image(key, message);
    return reflected_crc32(WAY_POLYNOMIAL[way], message);
  endfunction

  function automatic int unsigned bucket_of(key_word_t key, int way);
    return int'(way_hash(key, way)) & int'(BUCKETS - 1);
  endfunction

  function automatic fields_t fields_from_key(key_word_t key);
    fields_t f;
    f.kind = int'(key[KEY_KIND+:2]);
    f.ipv6 = key[KEY_IPV6];
    f.checksum_present = key[KEY_CHECKSUM];
    f.protocol = key[KEY_PROTOCOL+:8];
    f.src_port = key[KEY_SRC_PORT+:16];
    f.dst_port = key[KEY_DST_PORT+:16];
    f.ssrc = key[KEY_SSRC+:32];
    for (int i = 0; i < 4; i++) begin
      f.src_addr[32*(3-i)+:32] = key[KEY_SRC_ADDR+32*i+:32];
      f.dst_addr[32*(3-i)+:32] = key[KEY_DST_ADDR+32*i+:32];
    end
    f.flow_label = key[KEY_FLOW_LABEL+:20];
    return f;
  endfunction

  // state words

  // tag of a context that replaces one holding this tag, never zero
  function automatic bit [3:0] next_incarnation(bit [3:0] previous);
    return previous == 4'd15 ? 4'd1 : previous + 4'd1;
  endfunction

  function automatic bit [3:0] state_incarnation(state_word_t word);
    return word[336+:4];
  endfunction

  // failure count after one more failure
  function automatic int failure_step(int failures);
    return failures >= FAILURE_COUNT_TOP ? FAILURE_COUNT_WRAP : failures + 1;
  endfunction

  // a failure count that draws a NACK or STATIC-NACK
  function automatic bit failure_reported(int failures);
    return failures == 1 || failures == 2 || failures == 4 || failures == 8 ||
        (failures != 0 && failures % 16 == 0);
  endfunction

  function automatic state_word_t pack_compressor(compressor_state_t s);
    state_word_t word;
    word = '0;
    word[1:0] = 2'(s.state);
    word[3:2] = 2'(s.mode);
    word[8:4] = 5'(s.update_repeat);
    word[13:9] = 5'(s.offset_repeat);
    word[18:14] = 5'(s.block_count);
    word[21:20] = 2'(s.unacknowledged >> 12);
    word[22] = s.df;
    word[23] = s.padding;
    word[24] = s.checksum_present;
    word[31:25] = s.payload_type;
    word[32+:32] = {s.last_refresh, s.refresh_count};
    word[64+:32] = {s.sn_high, s.sn_low};
    word[96+:32] = {s.sn_high_previous, s.sn_low_previous};
    word[128+:32] = s.ts_low;
    word[160+:32] = s.ts_high;
    word[192+:32] = s.ts_low_previous;
    word[224+:32] = s.ts_high_previous;
    word[256+:32] = {s.did, s.dts};
    word[288+:32] = {s.ttl, s.tos, s.residue_or_sn};
    word[320+:32] = {12'(s.unacknowledged), s.incarnation, s.pending_sn};
    word[352+:16] = s.highest_sent;
    return word;
  endfunction

  function automatic compressor_state_t unpack_compressor(state_word_t word);
    compressor_state_t s;
    s.state = int'(word[1:0]);
    s.mode = int'(word[3:2]);
    s.update_repeat = int'(word[8:4]);
    s.offset_repeat = int'(word[13:9]);
    s.block_count = int'(word[18:14]);
    s.df = word[22];
    s.padding = word[23];
    s.checksum_present = word[24];
    s.payload_type = word[31:25];
    {s.last_refresh, s.refresh_count} = word[32+:32];
    {s.sn_high, s.sn_low} = word[64+:32];
    {s.sn_high_previous, s.sn_low_previous} = word[96+:32];
    s.ts_low = word[128+:32];
    s.ts_high = word[160+:32];
    s.ts_low_previous = word[192+:32];
    s.ts_high_previous = word[224+:32];
    {s.did, s.dts} = word[256+:32];
    {s.ttl, s.tos, s.residue_or_sn} = word[288+:32];
    s.pending_sn = word[320+:16];
    s.incarnation = word[336+:4];
    s.unacknowledged = int'({word[21:20], word[340+:12]});
    s.highest_sent = word[352+:16];
    return s;
  endfunction

  function automatic state_word_t pack_decompressor(decompressor_state_t s);
    state_word_t word;
    word = '0;
    word[1:0] = 2'(s.state);
    word[11:4] = 8'(s.failures);
    word[22] = s.df;
    word[23] = s.padding;
    word[24] = s.checksum_present;
    word[31:25] = s.payload_type;
    word[32+:32] = {s.sn_ref_previous, s.sn_ref};
    word[64+:32] = s.ts_ref;
    word[96+:32] = s.ts_ref_previous;
    word[128+:32] = {s.did, s.dts};
    word[160+:32] = {s.did_previous, s.dts_previous};
    word[192+:32] = s.residue;
    word[224+:32] = {s.ttl, s.tos, s.stride};
    word[256+:16] = {8'(s.ack_count), s.incarnation_seen, 2'b0, s.mode_seen};
    return word;
  endfunction

  function automatic decompressor_state_t unpack_decompressor(state_word_t word);
    decompressor_state_t s;
    s.state = int'(word[1:0]);
    s.failures = int'(word[11:4]);
    s.df = word[22];
    s.padding = word[23];
    s.checksum_present = word[24];
    s.payload_type = word[31:25];
    {s.sn_ref_previous, s.sn_ref} = word[32+:32];
    s.ts_ref = word[64+:32];
    s.ts_ref_previous = word[96+:32];
    {s.did, s.dts} = word[128+:32];
    {s.did_previous, s.dts_previous} = word[160+:32];
    s.residue = word[192+:32];
    {s.ttl, s.tos, s.stride} = word[224+:32];
    s.mode_seen = word[256+:2];
    s.incarnation_seen = word[260+:4];
    s.ack_count = int'(word[264+:8]);
    return s;
  endfunction

endpackage
