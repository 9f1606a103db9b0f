package pmap_parser_ref_pkg;

  import pmap_pkg::*;

  `include "pmap_programs.svh"

  localparam int unsigned MAX_FRAME_BYTES = 400;

  typedef logic [7:0] frame_t[$];
  typedef logic [7:0] header_bytes_t[HDR_BYTES];

  // xorshift generator, so every run depends on the seed alone
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(input longint unsigned seed);
    rng_state = seed * 64'h2545_F491_4F6C_DD1D + 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 0) begin
      rng_state = 1;
    end
  endfunction

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic logic [7:0] rand8();
    return 8'(rand32());
  endfunction

  // header builders

  function automatic void push16(inout frame_t frame, input logic [15:0] value);
    frame.push_back(value[15:8]);
    frame.push_back(value[7:0]);
  endfunction

  function automatic void push32(inout frame_t frame, input logic [31:0] value);
    push16(frame, value[31:16]);
    push16(frame, value[15:0]);
  endfunction

  function automatic void push_random(inout frame_t frame, input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      frame.push_back(rand8());
    end
  endfunction

  function automatic void build_ipv4(inout frame_t frame, input int unsigned ihl,
                                     input logic [7:0] protocol);
    frame.push_back({4'd4, 4'(ihl)});
    frame.push_back(rand8());
    push16(frame, 16'(rand32()));
    push16(frame, 16'(rand32()));
    push16(frame, 16'(rand32()));
    frame.push_back(rand8());
    frame.push_back(protocol);
    push16(frame, 16'(rand32()));
    push32(frame, rand32());
    push32(frame, rand32());
    if (ihl > 5) begin
      push_random(frame, (ihl - 5) * 4);
    end
  endfunction

  function automatic void build_ipv6(inout frame_t frame, input logic [7:0] next_header);
    frame.push_back({4'd6, 4'(rand32())});
    push_random(frame, 3);
    push16(frame, 16'(rand32()));
    frame.push_back(next_header);
    frame.push_back(rand8());
    push_random(frame, 32);
  endfunction

  function automatic void build_udp(inout frame_t frame, input logic [15:0] dst_port);
    push16(frame, 16'(rand32()));
    push16(frame, dst_port);
    push16(frame, 16'(rand32()));
    push16(frame, 16'(rand32()));
  endfunction

  function automatic void build_rtp(inout frame_t frame);
    frame.push_back({2'd2, 6'(rand32())});
    frame.push_back(rand8());
    push16(frame, 16'(rand32()));
    push32(frame, rand32());
    push32(frame, rand32());
  endfunction

  // compressed header: first byte 0x80 and above, packet type in bits 7:6 of byte 2
  function automatic void build_comp(inout frame_t frame, input logic [1:0] packet_type,
                                     input int unsigned length);
    frame.push_back({1'b1, 7'(rand32())});
    frame.push_back(rand8());
    frame.push_back({packet_type, 6'(rand32())});
    push_random(frame, length - 3);
  endfunction

  // reference parser over the header bytes, one layer per loop pass

  function automatic logic [7:0] byte_at(input header_bytes_t header, input int unsigned index);
    return (index < HDR_BYTES) ? header[index] : 8'h00;
  endfunction

  function automatic logic [15:0] word_at(input header_bytes_t header, input int unsigned index);
    return {byte_at(header, index), byte_at(header, index + 1)};
  endfunction

  function automatic logic [31:0] long_at(input header_bytes_t header, input int unsigned index);
    return {word_at(header, index), word_at(header, index + 2)};
  endfunction

  function automatic int find_entry(input pmap_parser_bank_t bank,
                                    input logic [PARSER_STATE_W-1:0] state,
                                    input logic [PARSER_LOOKAHEAD_W-1:0] lookahead);
    for (int entry = 0; entry < int'(PARSER_ENTRIES); entry++) begin
      logic state_ok;
      logic lookahead_ok;
      state_ok = 1'b1;
      lookahead_ok = 1'b1;
      for (int unsigned bit_index = 0; bit_index < PARSER_STATE_W; bit_index++) begin
        if (bank[entry].mask.state[bit_index] &&
            (bank[entry].key.state[bit_index] != state[bit_index])) begin
          state_ok = 1'b0;
        end
      end
      for (int unsigned bit_index = 0; bit_index < PARSER_LOOKAHEAD_W; bit_index++) begin
        if (bank[entry].mask.lookahead[bit_index] &&
            (bank[entry].key.lookahead[bit_index] != lookahead[bit_index])) begin
          lookahead_ok = 1'b0;
        end
      end
      if (bank[entry].valid && state_ok && lookahead_ok) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic void reference_parse(
      input header_bytes_t header, input pmap_parser_bank_t bank,
      input logic [PARSER_STATE_W-1:0] start_state, input int unsigned frame_length,
      input logic length_known, output phv_t phv, output parse_status_e status,
      output int unsigned layers_walked);
    int unsigned offset;
    logic [PARSER_STATE_W-1:0] state;
    logic [PARSER_LOOKAHEAD_W-1:0] lookahead;

    phv = '0;
    status = PARSE_OK;
    layers_walked = 0;
    offset = 0;
    state = start_state;
    lookahead = word_at(header, 0);

    for (int unsigned layer = 0; layer < PARSER_LAYERS; layer++) begin
      int entry;
      int unsigned length_byte;
      int unsigned length;
      int unsigned end_offset;

      if (state == PARSER_STATE_DONE) begin
        break;
      end
      entry = find_entry(bank, state, lookahead);
      if (entry < 0) begin
        status = PARSE_UNMATCHED;
        break;
      end
      layers_walked++;
      length_byte = int'(byte_at(header, offset + int'(bank[entry].action.length_offset)));
      if (bank[entry].action.length_mode == LEN_IHL) begin
        length = 4 * (length_byte % 16);
      end else if (bank[entry].action.length_mode == LEN_BYTE_X8) begin
        length = 8 * (length_byte + 1);
      end else begin
        length = int'(bank[entry].action.fixed_length);
      end
      end_offset = offset + length;

      // fields and layer offset are written even when the layer ends out of bounds
      if (bank[entry].action.layer == LAYER_IPV4) begin
        phv.ip_valid = 1'b1;
        phv.ip_offset = hdr_offset_t'(offset);
        phv.ip = '0;
        phv.ip.ihl = byte_at(header, offset) [3:0];
        phv.ip.tos = byte_at(header, offset + 1);
        phv.ip.length = word_at(header, offset + 2);
        phv.ip.ip_id = word_at(header, offset + 4);
        phv.ip.flags = 3'(word_at(header, offset + 6) >> 13);
        phv.ip.fragment = 13'(word_at(header, offset + 6));
        phv.ip.ttl = byte_at(header, offset + 8);
        phv.ip.protocol = byte_at(header, offset + 9);
        phv.ip.checksum = word_at(header, offset + 10);
        phv.ip.src_addr = {96'd0, long_at(header, offset + 12)};
        phv.ip.dst_addr = {96'd0, long_at(header, offset + 16)};
      end else if (bank[entry].action.layer == LAYER_IPV6) begin
        logic [27:0] first_word;
        first_word = 28'(long_at(header, offset));
        phv.ip_valid = 1'b1;
        phv.ip_offset = hdr_offset_t'(offset);
        phv.ip = '0;
        phv.ip.version6 = 1'b1;
        phv.ip.tos = first_word[27:20];
        phv.ip.flow_label = first_word[19:0];
        phv.ip.length = word_at(header, offset + 4);
        phv.ip.protocol = byte_at(header, offset + 6);
        phv.ip.ttl = byte_at(header, offset + 7);
        for (int unsigned word = 0; word < 4; word++) begin
          phv.ip.src_addr[127-32*word-:32] = long_at(header, offset + 8 + 4 * word);
          phv.ip.dst_addr[127-32*word-:32] = long_at(header, offset + 24 + 4 * word);
        end
      end else if (bank[entry].action.layer == LAYER_UDP) begin
        phv.udp_valid = 1'b1;
        phv.udp_offset = hdr_offset_t'(offset);
        phv.udp.src_port = word_at(header, offset);
        phv.udp.dst_port = word_at(header, offset + 2);
        phv.udp.length = word_at(header, offset + 4);
        phv.udp.checksum = word_at(header, offset + 6);
      end else if (bank[entry].action.layer == LAYER_RTP) begin
        logic [15:0] first_word;
        first_word = word_at(header, offset);
        phv.rtp_valid = 1'b1;
        phv.rtp_offset = hdr_offset_t'(offset);
        phv.rtp.version = first_word[15:14];
        phv.rtp.padding = first_word[13];
        phv.rtp.extension = first_word[12];
        phv.rtp.csrc_count = first_word[11:8];
        phv.rtp.marker = first_word[7];
        phv.rtp.payload_type = first_word[6:0];
        phv.rtp.sequence_number = word_at(header, offset + 2);
        phv.rtp.timestamp = long_at(header, offset + 4);
        phv.rtp.ssrc = long_at(header, offset + 8);
      end else if (bank[entry].action.layer == LAYER_COMP) begin
        phv.comp_valid  = 1'b1;
        phv.comp_offset = hdr_offset_t'(offset);
        for (int unsigned index = 0; index < COMP_HDR_BYTES; index++) begin
          phv.comp[8*index+:8] = byte_at(header, offset + index);
        end
      end

      if (length_known && (end_offset > frame_length)) begin
        status = PARSE_TRUNCATED;
        break;
      end
      if (end_offset > HDR_BYTES) begin
        status = PARSE_TOO_LONG;
        break;
      end

      phv.header_length = hdr_offset_t'(end_offset);
      lookahead = word_at(header, offset + int'(bank[entry].action.lookahead_offset));
      state = bank[entry].action.done ? PARSER_STATE_DONE : bank[entry].action.next_state;
      offset = end_offset;
    end

    if ((status == PARSE_OK) && (state != PARSER_STATE_DONE)) begin
      status = PARSE_TOO_LONG;
    end
  endfunction

endpackage
