package pmap_decompress_ref_pkg;
  import pmap_pkg::*;
  import pmap_decompress_pkg::*;

  typedef longint unsigned u64_t;
  typedef byte unsigned bytes_t[$];
  typedef byte unsigned comp_t[COMP_HDR_BYTES];

  function automatic u64_t mask_of(int unsigned width);
    return (width >= 64) ? '1 : ((u64_t'(1) << width) - 1);
  endfunction

  function automatic longint sign8(logic [7:0] value);
    return longint'($signed(value));
  endfunction

  // interval decoding, by search over the interval and by its closed form
  function automatic u64_t search_interval(int unsigned n, int unsigned k, longint p, u64_t r,
                                           u64_t reference);
    u64_t low;
    u64_t value;
    low = u64_t'(longint'(reference) - p) & mask_of(n);
    for (u64_t step = 0; step < (u64_t'(1) << k); step++) begin
      value = (low + step) & mask_of(n);
      if ((value & mask_of(k)) == (r & mask_of(k))) begin
        return value;
      end
    end
    return '1;
  endfunction

  function automatic u64_t interval_value(int unsigned n, int unsigned k, longint p, u64_t r,
                                          u64_t reference);
    u64_t low;
    if (k >= n) begin
      return r & mask_of(n);
    end
    low = u64_t'(longint'(reference) - p) & mask_of(n);
    return (low + ((r - low) & mask_of(k))) & mask_of(n);
  endfunction

  // the four candidates of the specification's table
  typedef struct {
    u64_t sn;
    u64_t ts;
    u64_t dts;
    u64_t did;
  } plain_candidate_t;

  typedef struct {
    int unsigned k_sn;
    logic [7:0]  p_sn;
    u64_t        sn;
    int unsigned k_ts;
    logic [7:0]  p_ts;
    u64_t        ts;
    bit          carries_ts;
    bit          carries_ip_id;
    u64_t        ip_id;
  } plain_packet_t;

  function automatic u64_t implied(int unsigned sn_n, int unsigned ts_n, u64_t sn, u64_t dts,
                                   u64_t ts_ref);
    return interval_value(ts_n, sn_n, longint'(u64_t'(1) << (sn_n - 1)), (sn + dts) & mask_of(sn_n),
                          ts_ref);
  endfunction

  function automatic plain_candidate_t one_candidate(
      int unsigned sn_n, int unsigned ts_n, plain_packet_t packet, u64_t sn, u64_t ts_ref,
      u64_t ts_decoded, u64_t dts_used, u64_t did_used);
    plain_candidate_t result;
    result.sn = sn;
    if (packet.carries_ts) begin
      result.ts  = ts_decoded;
      result.dts = (ts_decoded - sn) & mask_of(sn_n);
    end else begin
      result.ts  = implied(sn_n, ts_n, sn, dts_used, ts_ref);
      result.dts = dts_used & mask_of(sn_n);
    end
    result.did = packet.carries_ip_id ?
        ((packet.ip_id - sn) & mask_of(sn_n)) : (did_used & mask_of(sn_n));
    return result;
  endfunction

  function automatic void plain_candidates(int unsigned sn_n, int unsigned ts_n,
                                           plain_packet_t packet, decomp_refs_t refs,
                                           ref plain_candidate_t out[CANDIDATES]);
    u64_t sn_primary;
    u64_t sn_prev;
    u64_t ts_primary;
    u64_t ts_prev;
    u64_t sn_ref;
    u64_t sn_ref_prev;
    u64_t ts_ref;
    u64_t ts_ref_prev;
    sn_ref = u64_t'(refs.sn_ref);
    sn_ref_prev = u64_t'(refs.sn_ref_prev);
    ts_ref = u64_t'(refs.ts_ref);
    ts_ref_prev = u64_t'(refs.ts_ref_prev);
    sn_primary = interval_value(sn_n, packet.k_sn, sign8(packet.p_sn), packet.sn, sn_ref);
    sn_prev = interval_value(sn_n, packet.k_sn, sign8(packet.p_sn), packet.sn, sn_ref_prev);
    ts_primary = interval_value(ts_n, packet.k_ts, sign8(packet.p_ts), packet.ts, ts_ref);
    ts_prev = interval_value(ts_n, packet.k_ts, sign8(packet.p_ts), packet.ts, ts_ref_prev);
    out[CANDIDATE_PRIMARY] = one_candidate(sn_n, ts_n, packet, sn_primary, ts_ref, ts_primary,
                                           u64_t'(refs.dts), u64_t'(refs.did));
    out[CANDIDATE_WRAP] = one_candidate(
        sn_n,
        ts_n,
        packet,
        (sn_primary + (u64_t'(1) << packet.k_sn)) & mask_of(
            sn_n
        ),
        ts_ref,
        ts_primary,
        u64_t'(refs.dts),
        u64_t'(refs.did)
    );
    out[CANDIDATE_PREV] = one_candidate(sn_n, ts_n, packet, sn_prev, ts_ref_prev, ts_prev,
                                        u64_t'(refs.dts), u64_t'(refs.did));
    out[CANDIDATE_STRIDE] = one_candidate(
        sn_n,
        ts_n,
        packet,
        sn_primary,
        ts_ref,
        ts_primary,
        u64_t'(refs.dts_prev),
        u64_t'(refs.did_prev)
    );
  endfunction

  // byte strings
  function automatic void push16(ref bytes_t bytes, input logic [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref bytes_t bytes, input logic [31:0] value);
    push16(bytes, value[31:16]);
    push16(bytes, value[15:0]);
  endfunction

  function automatic void push_bits(ref bit bits[$], input u64_t value, input int unsigned width);
    for (int index = int'(width) - 1; index >= 0; index--) begin
      bits.push_back(value[index]);
    end
  endfunction

  function automatic u64_t read_bits(comp_t comp, int unsigned position, int unsigned width);
    u64_t value;
    value = 0;
    for (int unsigned index = 0; index < width; index++) begin
      value = (value << 1) | u64_t'(comp[(position+index)/8][7-((position+index)%8)]);
    end
    return value;
  endfunction

  function automatic logic [15:0] read16(comp_t comp, int unsigned index);
    return {comp[index], comp[index+1]};
  endfunction

  function automatic logic [31:0] read32(comp_t comp, int unsigned index);
    return {read16(comp, index), read16(comp, index + 2)};
  endfunction

  function automatic int unsigned crc_width_of(logic [1:0] index);
    case (index)
      2'd0: return 3;
      2'd1: return 7;
      2'd2: return 8;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned header_bytes_of(logic [1:0] kind, bit ipv6);
    int unsigned length;
    length = ipv6 ? 40 : 20;
    if ((kind == 2'd1) || (kind == 2'd2)) length += 8;
    if (kind == 2'd2) length += 12;
    return length;
  endfunction

  // common bytes
  // byte 2 bits 5:4 hold the marker and a zero, or an IR's mode
  function automatic void push_common(ref bytes_t bytes, input logic [14:0] cid,
                                      input logic [1:0] packet_type, input logic [1:0] flags,
                                      input logic [3:0] format);
    bytes.push_back({1'b1, cid[14:8]});
    bytes.push_back(cid[7:0]);
    bytes.push_back({packet_type, flags, format});
  endfunction

  // compressed format: bit field, optional length, optional checksum
  typedef struct {
    logic [14:0] cid;
    logic [3:0]  format;
    bit          marker;
    int unsigned k_sn;
    int unsigned k_ts;
    bit          carries_ip_id;
    bit          carries_length;
    int unsigned crc_width;
    u64_t        sn;
    u64_t        ts;
    logic [15:0] ip_id;
    u64_t        crc;
    logic [15:0] ip_length;
    bit          checksum_present;
    logic [15:0] checksum;
  } compressed_t;

  function automatic void encode_compressed(compressed_t packet, ref bytes_t bytes);
    bit bits[$];
    logic [7:0] value;
    bytes.delete();
    push_common(bytes, packet.cid, 2'd0, {packet.marker, 1'b0}, packet.format);
    push_bits(bits, packet.sn, packet.k_sn);
    push_bits(bits, packet.ts, packet.k_ts);
    if (packet.carries_ip_id) push_bits(bits, u64_t'(packet.ip_id), 16);
    push_bits(bits, packet.crc, packet.crc_width);
    while ((bits.size() % 8) != 0) bits.push_back(1'b0);
    for (int index = 0; index < bits.size(); index += 8) begin
      for (int position = 0; position < 8; position++) value[7-position] = bits[index+position];
      bytes.push_back(value);
    end
    if (packet.carries_length) push16(bytes, packet.ip_length);
    if (packet.checksum_present) push16(bytes, packet.checksum);
  endfunction

  // IR-DYN
  typedef struct {
    logic [14:0] cid;
    logic [3:0]  format;
    bit          marker;
    logic [1:0]  kind;
    bit          ipv6;
    bit          checksum_present;
    bit          padding;
    bit          df;
    logic [7:0]  tos;
    logic [7:0]  ttl;
    logic [6:0]  payload_type;
    logic [15:0] sn;
    logic [15:0] ip_id;
    logic [15:0] stride;
    logic [31:0] ts;
    logic [31:0] residue;
    logic [15:0] ip_length;
    logic [15:0] checksum;
    logic [1:0]  mode;
    logic [3:0]  incarnation;
    bit          crc32;
    logic [31:0] crc;
  } dynamic_t;

  function automatic void encode_dynamic(dynamic_t packet, ref bytes_t bytes);
    bytes.delete();
    push_common(bytes, packet.cid, 2'd1, {packet.marker, 1'b0}, packet.format);
    bytes.push_back(
        {packet.kind, packet.ipv6, packet.checksum_present, packet.padding, packet.df, 2'b00});
    bytes.push_back(packet.tos);
    bytes.push_back(packet.ttl);
    bytes.push_back({1'b0, packet.payload_type});
    bytes.push_back({2'b00, packet.mode, packet.incarnation});
    push16(bytes, packet.sn);
    push16(bytes, packet.ip_id);
    push16(bytes, packet.stride);
    push32(bytes, packet.ts);
    push32(bytes, packet.residue);
    push16(bytes, packet.ip_length);
    if (packet.checksum_present) push16(bytes, packet.checksum);
    if (packet.crc32) push32(bytes, packet.crc);
    else bytes.push_back(packet.crc[7:0]);
  endfunction

  // IR prefix
  typedef struct {
    logic [14:0] cid;
    logic [3:0]  format;
    logic [1:0]  kind;
    bit          ipv6;
    logic [15:0] sn;
    logic [15:0] stride;
    logic [31:0] ts;
    logic [1:0]  mode;
    logic [3:0]  incarnation;
    bit          crc32;
    logic [31:0] crc;
  } prefix_t;

  function automatic void encode_prefix(prefix_t packet, ref bytes_t bytes);
    bytes.delete();
    push_common(bytes, packet.cid, 2'd2, packet.mode, packet.format);
    bytes.push_back({packet.kind, packet.ipv6, 1'b0, packet.incarnation});
    push16(bytes, packet.sn);
    push16(bytes, packet.stride);
    push32(bytes, packet.ts);
    if (packet.crc32) begin
      push32(bytes, packet.crc);
    end else begin
      push16(bytes, 16'd0);
      bytes.push_back(8'h00);
      bytes.push_back(packet.crc[7:0]);
    end
  endfunction

  // one's-complement checksum of an IPv4 header held as bytes
  function automatic logic [15:0] ones_sum(bytes_t header, int start, int count);
    int unsigned sum;
    sum = 0;
    for (int index = 0; index < count; index += 2) begin
      sum += 32'({header[start+index], header[start+index+1]});
    end
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return sum[15:0];
  endfunction

  // headers as the deparser writes them from a header vector
  // the offsets and the compressed header are not part of the headers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void serialize(phv_t phv, ref bytes_t bytes);
    logic [15:0] checksum;
    bytes.delete();
    if (phv.ip_valid && !phv.ip.version6) begin
      bytes.push_back(8'h45);
      bytes.push_back(phv.ip.tos);
      push16(bytes, phv.ip.length);
      push16(bytes, phv.ip.ip_id);
      push16(bytes, {phv.ip.flags, phv.ip.fragment});
      bytes.push_back(phv.ip.ttl);
      bytes.push_back(phv.ip.protocol);
      push16(bytes, 16'd0);
      push32(bytes, phv.ip.src_addr[31:0]);
      push32(bytes, phv.ip.dst_addr[31:0]);
      checksum  = ~ones_sum(bytes, 0, 20);
      bytes[10] = checksum[15:8];
      bytes[11] = checksum[7:0];
    end else if (phv.ip_valid) begin
      bytes.push_back({4'h6, phv.ip.tos[7:4]});
      bytes.push_back({phv.ip.tos[3:0], phv.ip.flow_label[19:16]});
      push16(bytes, phv.ip.flow_label[15:0]);
      push16(bytes, phv.ip.length);
      bytes.push_back(phv.ip.protocol);
      bytes.push_back(phv.ip.ttl);
      for (int word = 3; word >= 0; word--) push32(bytes, phv.ip.src_addr[32*word+:32]);
      for (int word = 3; word >= 0; word--) push32(bytes, phv.ip.dst_addr[32*word+:32]);
    end
    if (phv.udp_valid) begin
      push16(bytes, phv.udp.src_port);
      push16(bytes, phv.udp.dst_port);
      push16(bytes, phv.udp.length);
      push16(bytes, phv.udp.checksum);
    end
    if (phv.rtp_valid) begin
      bytes.push_back({phv.rtp.version, phv.rtp.padding, phv.rtp.extension, phv.rtp.csrc_count});
      bytes.push_back({phv.rtp.marker, phv.rtp.payload_type});
      push16(bytes, phv.rtp.sequence_number);
      push32(bytes, phv.rtp.timestamp);
      push32(bytes, phv.rtp.ssrc);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // original headers of a flow, the truth a rebuild must reproduce
  typedef struct {
    logic [1:0]   kind;
    bit           ipv6;
    logic [7:0]   tos;
    logic [7:0]   ttl;
    logic [7:0]   protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [19:0]  flow_label;
    bit           df;
    logic [15:0]  ip_id;
    logic [15:0]  ip_length;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [15:0]  udp_length;
    logic [15:0]  checksum;
    bit           padding;
    bit           marker;
    logic [6:0]   payload_type;
    logic [15:0]  sn;
    logic [31:0]  timestamp;
    logic [31:0]  ssrc;
  } original_t;

  function automatic void original_bytes(original_t header, ref bytes_t bytes);
    logic [15:0] checksum;
    bytes.delete();
    if (!header.ipv6) begin
      bytes.push_back({4'h4, 4'h5});
      bytes.push_back(header.tos);
      push16(bytes, header.ip_length);
      push16(bytes, header.ip_id);
      bytes.push_back({1'b0, header.df, 6'd0});
      bytes.push_back(8'h00);
      bytes.push_back(header.ttl);
      bytes.push_back(header.protocol);
      push16(bytes, 16'd0);
      push32(bytes, header.src_addr[31:0]);
      push32(bytes, header.dst_addr[31:0]);
      checksum  = ~ones_sum(bytes, 0, 20);
      bytes[10] = checksum[15:8];
      bytes[11] = checksum[7:0];
    end else begin
      bytes.push_back({4'h6, header.tos[7:4]});
      bytes.push_back({header.tos[3:0], header.flow_label[19:16]});
      push16(bytes, header.flow_label[15:0]);
      push16(bytes, header.ip_length);
      bytes.push_back(header.protocol);
      bytes.push_back(header.ttl);
      for (int word = 3; word >= 0; word--) push32(bytes, header.src_addr[32*word+:32]);
      for (int word = 3; word >= 0; word--) push32(bytes, header.dst_addr[32*word+:32]);
    end
    if (header.kind != 2'd0) begin
      push16(bytes, header.src_port);
      push16(bytes, header.dst_port);
      push16(bytes, header.udp_length);
      push16(bytes, header.checksum);
    end
    if (header.kind == 2'd2) begin
      bytes.push_back({2'd2, header.padding, 1'b0, 4'd0});
      bytes.push_back({header.marker, header.payload_type});
      push16(bytes, header.sn);
      push32(bytes, header.timestamp);
      push32(bytes, header.ssrc);
    end
  endfunction

  // the header vector fields a parser would extract from an original header
  function automatic void parsed_layers(original_t header, hdr_offset_t ip_offset, ref phv_t phv);
    phv.ip = '0;
    phv.ip.version6 = header.ipv6;
    phv.ip.tos = header.tos;
    phv.ip.ttl = header.ttl;
    phv.ip.protocol = header.protocol;
    phv.ip.length = header.ip_length;
    phv.ip_valid = 1'b1;
    phv.ip_offset = ip_offset;
    if (header.ipv6) begin
      phv.ip.flow_label = header.flow_label;
      phv.ip.src_addr   = header.src_addr;
      phv.ip.dst_addr   = header.dst_addr;
    end else begin
      phv.ip.ihl            = 4'd5;
      phv.ip.ip_id          = header.ip_id;
      phv.ip.flags          = {1'b0, header.df, 1'b0};
      phv.ip.src_addr[31:0] = header.src_addr[31:0];
      phv.ip.dst_addr[31:0] = header.dst_addr[31:0];
    end
    begin
      bytes_t image;
      original_bytes(header, image);
      phv.ip.checksum = header.ipv6 ? 16'd0 : {image[10], image[11]};
    end
    phv.udp = '0;
    phv.rtp = '0;
    phv.udp_valid = header.kind != 2'd0;
    phv.udp_offset = ip_offset + (header.ipv6 ? 8'd40 : 8'd20);
    phv.udp.src_port = header.src_port;
    phv.udp.dst_port = header.dst_port;
    phv.udp.length = header.udp_length;
    phv.udp.checksum = header.checksum;
    phv.rtp_valid = header.kind == 2'd2;
    phv.rtp_offset = phv.udp_offset + 8'd8;
    phv.rtp.version = 2'd2;
    phv.rtp.padding = header.padding;
    phv.rtp.marker = header.marker;
    phv.rtp.payload_type = header.payload_type;
    phv.rtp.sequence_number = header.sn;
    phv.rtp.timestamp = header.timestamp;
    phv.rtp.ssrc = header.ssrc;
  endfunction

  // key word in the control port's layout
  function automatic logic [CTX_KEY_WORDS*32-1:0] key_word(original_t header);
    logic [CTX_KEY_WORDS*32-1:0] key;
    key = '0;
    key[15:0] = 16'($urandom);
    key[18:16] = 3'($urandom);
    key[20:19] = 2'd2;
    key[22:21] = header.kind;
    key[23] = header.ipv6;
    key[31] = 1'b1;
    key[39:32] = 8'($urandom);
    key[47:40] = header.protocol;
    key[62:48] = 15'($urandom);
    if (header.kind != 2'd0) begin
      key[79:64] = header.src_port;
      key[95:80] = header.dst_port;
    end
    if (header.kind == 2'd2) key[127:96] = header.ssrc;
    for (int word = 0; word < 4; word++) begin
      if (header.ipv6 || (word == 3)) begin
        key[(4+word)*32+:32] = header.src_addr[(3-word)*32+:32];
        key[(8+word)*32+:32] = header.dst_addr[(3-word)*32+:32];
      end
    end
    if (header.ipv6) key[12*32+:20] = header.flow_label;
    return key;
  endfunction

  // expected unpacked record, read from the bytes with the specification's layouts
  typedef struct {
    decomp_fields_t fields;
    bit             carried;
    logic [15:0]    ip_length;
    frame_len_t     payload_length;
    frame_len_t     payload_length_checksum;
    bit             ir_checksum_present;
  } unpacked_t;

  // the model reads only the fields the specification names
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit ir_fits(comp_t comp, phv_t phv);
    logic        [ 1:0] kind;
    bit                 ipv6;
    bit                 fit;
    bytes_t             header;
    hdr_offset_t        ip_end;
    logic        [15:0] payload;
    kind = comp[3][7:6];
    ipv6 = comp[3][5];
    fit = (kind != 2'd3) && phv.ip_valid && (phv.ip.version6 == ipv6) &&
        (32'(phv.ip_offset) == 32'(phv.comp_offset) + 16);
    if (!ipv6) begin
      header.push_back({4'h4, phv.ip.ihl});
      header.push_back(phv.ip.tos);
      push16(header, phv.ip.length);
      push16(header, phv.ip.ip_id);
      push16(header, {phv.ip.flags, phv.ip.fragment});
      header.push_back(phv.ip.ttl);
      header.push_back(phv.ip.protocol);
      push16(header, phv.ip.checksum);
      push32(header, phv.ip.src_addr[31:0]);
      push32(header, phv.ip.dst_addr[31:0]);
      fit = fit && (phv.ip.ihl == 4'd5) && (ones_sum(header, 0, 20) == 16'hffff) &&
          !phv.ip.flags[2] && !phv.ip.flags[0] && (phv.ip.fragment == 0);
    end
    ip_end  = phv.ip_offset + (ipv6 ? 8'd40 : 8'd20);
    payload = ipv6 ? phv.ip.length : phv.ip.length - 16'd20;
    if ((kind == 2'd1) || (kind == 2'd2)) begin
      fit = fit && phv.udp_valid && (phv.udp_offset == ip_end) && (phv.udp.length == payload);
    end
    if (kind == 2'd2) begin
      fit = fit && phv.rtp_valid && (phv.rtp_offset == ip_end + 8'd8) &&
          (phv.rtp.version == 2'd2) && !phv.rtp.extension && (phv.rtp.csrc_count == 0) &&
          (phv.rtp.sequence_number == read16(comp, 4));
    end
    return fit;
  endfunction

  function automatic unpacked_t model_unpack(pkt_ctrl_t ctrl, phv_t phv, format_raw_t entry_raw);
    unpacked_t             result;
    decomp_fields_t        fields;
    comp_t                 comp;
    logic           [ 1:0] packet_type;
    logic           [ 1:0] entry_type;
    logic           [ 1:0] crc_index;
    int unsigned           k_sn;
    int unsigned           k_ts;
    int unsigned           crc_width;
    int unsigned           position;
    int unsigned           length;
    int unsigned           header_end;
    bit                    entry_good;
    bit                    rtp;
    bit                    udp;
    bit                    ipv6;
    logic           [15:0] stride;

    for (int index = 0; index < COMP_HDR_BYTES; index++) comp[index] = phv.comp[8*index+:8];
    fields = '0;
    fields.valid = ctrl.valid && (ctrl.maint_op == MAINT_NONE) && phv.comp_valid;
    packet_type = comp[2][7:6];
    fields.packet_type = decomp_type_e'(packet_type);
    fields.carrier = ctrl.user.carrier;
    fields.cid = {comp[0][6:0], comp[1]};
    fields.format = comp[2][3:0];
    entry_type = entry_raw[1:0];
    crc_index = entry_raw[3:2];
    k_sn = 32'(entry_raw[12:8]);
    k_ts = 32'(entry_raw[21:16]);
    crc_width = crc_width_of(crc_index);
    fields.crc_index = decomp_crc_index_e'(crc_index);
    fields.embedded_offset = phv.comp_offset + 8'd16;
    rtp = comp[3][7:6] == 2'd2;
    udp = (comp[3][7:6] == 2'd1) || rtp;
    ipv6 = comp[3][5];

    case (packet_type)
      2'd0: begin
        entry_good = (k_sn >= 1) && (k_sn <= 16) && ((k_ts <= 16) || (k_ts == 32));
        fields.carries_length = entry_raw[4];
        fields.carries_marker = entry_raw[5];
        fields.carries_ip_id = entry_raw[6];
        fields.carries_ts = k_ts != 0;
        fields.k_sn = 5'(k_sn);
        fields.k_ts = 6'(k_ts);
        fields.p_sn = entry_raw[39:32];
        fields.p_ts = entry_raw[47:40];
        position = 24;
        if (entry_good) begin
          fields.sn = 16'(read_bits(comp, position, k_sn));
          position += k_sn;
          fields.ts_scaled = 32'(read_bits(comp, position, k_ts));
          position += k_ts;
          if (entry_raw[6]) begin
            fields.ip_id = 16'(read_bits(comp, position, 16));
            position += 16;
          end
          fields.crc = 32'(read_bits(comp, position, crc_width));
          position += crc_width;
        end
        length = (position + 7) / 8;
        if (entry_raw[4]) begin
          fields.ip_length = read16(comp, length);
          length += 2;
        end
        fields.udp_checksum = read16(comp, length);
        fields.marker = entry_raw[5] && comp[2][5];
      end
      2'd1: begin
        entry_good = crc_index >= 2;
        fields.carries_length = 1'b1;
        fields.carries_marker = 1'b1;
        fields.carries_ip_id = !ipv6;
        fields.carries_ts = rtp;
        fields.k_sn = 5'd16;
        fields.k_ts = 6'd32;
        fields.marker = comp[2][5];
        fields.dynamic.kind = decomp_kind_e'(comp[3][7:6]);
        fields.dynamic.ipv6 = ipv6;
        fields.dynamic.checksum_present = comp[3][4];
        fields.dynamic.padding = comp[3][3];
        fields.dynamic.df = comp[3][2];
        fields.dynamic.tos = comp[4];
        fields.dynamic.ttl = comp[5];
        fields.dynamic.payload_type = comp[6][6:0];
        fields.dynamic.mode = fb_mode_e'(comp[7][5:4]);
        fields.dynamic.incarnation = comp[7][3:0];
        fields.sn = read16(comp, 8);
        fields.ip_id = read16(comp, 10);
        fields.dynamic.stride = read16(comp, 12);
        fields.ts_scaled = read32(comp, 14);
        fields.dynamic.residue = read32(comp, 18);
        fields.ip_length = read16(comp, 22);
        length = 24;
        if (comp[3][4]) begin
          fields.udp_checksum = read16(comp, 24);
          length += 2;
        end
        if (crc_index == 2'd3) begin
          fields.crc = read32(comp, length);
          length += 4;
        end else begin
          fields.crc = 32'(comp[length]);
          length += 1;
        end
      end
      2'd2: begin
        entry_good = crc_index >= 2;
        fields.carries_length = 1'b1;
        fields.carries_marker = rtp;
        fields.carries_ip_id = !ipv6;
        fields.carries_ts = rtp;
        fields.k_sn = 5'd16;
        fields.k_ts = 6'd32;
        fields.sn = read16(comp, 4);
        fields.ts_scaled = read32(comp, 8);
        fields.crc = (crc_index == 2'd3) ? read32(comp, 12) : 32'(comp[15]);
        fields.ip_id = ipv6 ? 16'd0 : phv.ip.ip_id;
        fields.marker = rtp && phv.rtp.marker;
        fields.ip_length = phv.ip.length;
        fields.udp_checksum = udp ? phv.udp.checksum : 16'd0;
        fields.dynamic.kind = decomp_kind_e'(comp[3][7:6]);
        fields.dynamic.ipv6 = ipv6;
        fields.dynamic.checksum_present = udp && (phv.udp.checksum != 0);
        fields.dynamic.padding = rtp && phv.rtp.padding;
        fields.dynamic.df = !ipv6 && phv.ip.flags[1];
        fields.dynamic.tos = phv.ip.tos;
        fields.dynamic.ttl = phv.ip.ttl;
        fields.dynamic.payload_type = rtp ? phv.rtp.payload_type : 7'd0;
        fields.dynamic.stride = read16(comp, 6);
        stride = (fields.dynamic.stride == 0) ? 16'd1 : fields.dynamic.stride;
        fields.dynamic.residue = rtp ? phv.rtp.timestamp - 32'(stride) * fields.ts_scaled : 0;
        fields.dynamic.mode = fb_mode_e'(comp[2][5:4]);
        fields.dynamic.incarnation = comp[3][3:0];
        length = 16 + header_bytes_of(comp[3][7:6], ipv6);
      end
      default: begin
        entry_good = 1'b0;
        length = 0;
      end
    endcase
    if (packet_type != 2'd0) begin
      fields.dynamic.dts = rtp ? fields.ts_scaled[15:0] - fields.sn : 16'd0;
      fields.dynamic.did = ipv6 ? 16'd0 : fields.ip_id - fields.sn;
    end
    entry_good = entry_good && (entry_type == packet_type);
    fields.length = 7'(length);

    header_end = 32'(phv.comp_offset) + length;
    fields.format_error = fields.valid && (!entry_good || (header_end > HDR_BYTES) ||
        (ctrl.length_known && (header_end > 32'(ctrl.frame_length))) ||
        ((packet_type == 2'd0) && !entry_raw[4] && !ctrl.length_known) ||
        ((packet_type == 2'd2) && !ir_fits(comp, phv)));
    fields.checksum_end_error = fields.valid && (packet_type == 2'd0) &&
        ((header_end + 2 > HDR_BYTES) ||
         (ctrl.length_known && (header_end + 2 > 32'(ctrl.frame_length))));

    result.fields = fields;
    result.carried = fields.carries_length;
    result.ip_length = fields.ip_length;
    result.payload_length = ctrl.frame_length - frame_len_t'(header_end);
    // a checksum past the end leaves the payload as without it, whatever the packet type
    result.payload_length_checksum = ((header_end + 2 > HDR_BYTES) ||
                                      (ctrl.length_known &&
                                       (header_end + 2 > 32'(ctrl.frame_length)))) ?
        result.payload_length : ctrl.frame_length - frame_len_t'(header_end + 2);
    result.ir_checksum_present = (packet_type == 2'd2) && fields.dynamic.checksum_present;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
