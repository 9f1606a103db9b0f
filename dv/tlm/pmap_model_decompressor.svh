    static function candidate_t decode_candidate(format_t format, bit [31:0] sn_bits,
                                                 bit [31:0] ts_bits, bit [15:0] ip_id_bits,
                                                 bit [15:0] sn_reference,
                                                 bit [31:0] ts_reference, bit [15:0] dts,
                                                 bit [15:0] did, bit [15:0] sn_add, int kind);
      candidate_t candidate;
      candidate.sn = 16'(lsb_decode(sn_bits, format.k_sn, sign_extend(format.p_sn),
                                    32'(sn_reference), 16) + 32'(sn_add));
      if (format.k_ts != 0) begin
        candidate.ts_scaled = lsb_decode(ts_bits, format.k_ts, sign_extend(format.p_ts),
                                         ts_reference, 32);
        candidate.dts = kind == KIND_RTP ? 16'(candidate.ts_scaled[15:0] - candidate.sn) : 16'h0;
      end else begin
        candidate.ts_scaled = lsb_decode(32'(16'(candidate.sn + dts)), 16, 32'd32768,
                                         ts_reference, 32);
        candidate.dts = dts;
      end
      if (format.carries_ip_id) begin
        candidate.ip_id = ip_id_bits;
        candidate.did = 16'(ip_id_bits - candidate.sn);
      end else begin
        candidate.did = did;
        candidate.ip_id = 16'(candidate.sn + did);
      end
      return candidate;
    endfunction

    // the element a packet offers to the output FIFO
    static function void decide_element(pmap_expect outcome, fb_kind_e kind, int mode,
                                        bit [14:0] cid, bit [3:0] incarnation, bit [15:0] sn);
      fb_element_t element;
      element = '0;
      element.cid = ctx_id_t'(cid);
      element.incarnation = incarnation;
      element.kind = kind;
      element.mode = fb_mode_e'(mode);
      element.sn = sn;
      element.carrier = CARRIER_W'(outcome.frame.carrier);
      outcome.feedback_valid = 1'b1;
      outcome.feedback = element;
    endfunction

    // A failure of every candidate, a failing IR-DYN, or in O and R a drop for the context
    // state. The element kind is NACK for compressed packets and STATIC-NACK for IR-DYN.
    function void fail_crc(pmap_expect outcome, int index, decompressor_state_t s,
                           profile_t profile, fb_kind_e kind, bit [14:0] cid);
      s.failures = failure_step(s.failures);
      if (profile.failure_limit != 0 && s.failures >= profile.failure_limit)
        s.state = CONTEXT_STATIC;
      write_state(index, pack_decompressor(s));
      outcome.state_written = 1'b1;
      if (profile.feedback_mode != MODE_U && failure_reported(s.failures))
        decide_element(outcome, kind, profile.feedback_mode, cid, s.incarnation_seen, s.sn_ref);
    endfunction

    // ACK count and the ACK of a passing packet, after its own update of the state
    static function void decide_pass(pmap_expect outcome, ref decompressor_state_t s,
                                     input profile_t profile, input bit announce,
                                     input bit [15:0] sn, input bit [14:0] cid);
      int count;
      bit send;
      count = s.ack_count + 1;
      if (count > ACK_COUNT_TOP) count = ACK_COUNT_TOP;
      send = 1'b0;
      if (int'(s.mode_seen) != profile.feedback_mode) send = announce || count >= 16;
      if (announce && profile.feedback_mode != MODE_U) send = 1'b1;
      if (!announce && profile.feedback_mode == MODE_R && count >= profile.ack_interval)
        send = 1'b1;
      s.ack_count = send ? 0 : count;
      if (send)
        decide_element(outcome, FB_ACK, profile.feedback_mode, cid, s.incarnation_seen, sn);
    endfunction

    // references move on a pass, an offset that changed keeps its old value
    static function void move_references(ref decompressor_state_t s, input fields_t f);
      s.sn_ref_previous = s.sn_ref;
      s.ts_ref_previous = s.ts_ref;
      s.sn_ref = f.sn;
      s.ts_ref = f.ts_scaled;
      if (f.dts != s.dts) begin
        s.dts_previous = s.dts;
        s.dts = f.dts;
      end
      if (f.did != s.did) begin
        s.did_previous = s.did;
        s.did = f.did;
      end
      s.failures = 0;
    endfunction

    // an IR or IR-DYN sets the previous references and offsets to its own as well
    static function void take_references(ref decompressor_state_t s, input fields_t f);
      s.sn_ref = f.sn;
      s.sn_ref_previous = f.sn;
      s.ts_ref = f.ts_scaled;
      s.ts_ref_previous = f.ts_scaled;
      s.dts = f.dts;
      s.dts_previous = f.dts;
      s.did = f.did;
      s.did_previous = f.did;
      s.failures = 0;
    endfunction

    static function void take_dynamic(ref decompressor_state_t s, input fields_t f);
      s.df = f.df;
      s.padding = f.padding;
      s.checksum_present = f.checksum_present;
      s.payload_type = f.payload_type;
      s.tos = f.tos;
      s.ttl = f.ttl;
      s.residue = f.residue;
      s.stride = f.stride;
    endfunction

    // rebuilt frame, growth check and metadata of a packet that passed
    function void finish_decompression(pmap_expect outcome, fields_t f, int index,
                                       int comp_offset, int consumed, int format_index,
                                       crc_outcome_e verdict);
      byte unsigned header[$];
      int packet_length;
      if (f.kind == KIND_RTP)
        f.timestamp = f.residue + stride_used(f.stride) * f.ts_scaled;
      if (!f.ipv6) f.ip_id = 16'(f.sn + f.did);
      build_headers(header, f);
      splice(outcome, comp_offset, header, comp_offset + consumed);
      if ((outcome.data.size() + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES) >
          reserved_beats(outcome)) begin
        pass_with(outcome, REASON_PASS_GROWTH, index);
        return;
      end
      packet_length = f.ipv6 ? 40 + int'(f.ip_length) : int'(f.ip_length);
      outcome.meta = '0;
      outcome.meta.mode = MODE_DECOMPRESS;
      outcome.meta.reason = REASON_NONE;
      outcome.meta.ctx_valid = 1'b1;
      outcome.meta.ctx_id = context_id(index);
      outcome.meta.format = FORMAT_W'(format_index);
      outcome.meta.crc_outcome = verdict;
      outcome.meta.length_mismatch = outcome.data.size() != comp_offset + packet_length;
    endfunction

    function void decompress_ir(pmap_expect outcome, byte unsigned comp[$], format_t format,
                                int format_index, bit [14:0] cid, int comp_offset);
      fields_t f;
      profile_t profile;
      decompressor_state_t s;
      key_word_t key;
      int location[WAYS];
      string why;
      int kind;
      bit ipv6;
      int region;
      int index;
      logic [31:0] received;
      logic [31:0] computed;

      kind = int'(comp[3][7:6]);
      ipv6 = comp[3][5];
      region = region_length(kind, ipv6);
      if (kind == KIND_INVALID) begin
        drop_with(outcome, REASON_DROP_FORMAT, "IR of kind 3");
        return;
      end
      if (outcome.frame.data.size() <= int'(WINDOW_BYTES) &&
          comp_offset + IR_PREFIX_BYTES + region > outcome.frame.data.size()) begin
        drop_with(outcome, REASON_DROP_FORMAT, "IR past the frame end");
        return;
      end
      if (!outcome.phv.ip_valid || int'(outcome.phv.ip_offset) != comp_offset + IR_PREFIX_BYTES)
      begin
        drop_with(outcome, REASON_DROP_FORMAT, "no IP header behind the IR prefix");
        return;
      end
      if (profile_fit(outcome, kind, ipv6, why) != 0) begin
        drop_with(outcome, REASON_DROP_FORMAT, {"IR embedded headers: ", why});
        return;
      end

      f = packet_fields(outcome, kind, ipv6, kind == KIND_RTP ? bytes_word(comp, 6) : 16'h0);
      f.sn = bytes_word(comp, 4);
      f.ts_scaled = bytes_long(comp, 8);
      if (kind == KIND_RTP) begin
        if (f.sn != outcome.phv.rtp.sequence_number) begin
          drop_with(outcome, REASON_DROP_FORMAT, "IR SN copy differs from the RTP sequence");
          return;
        end
        f.residue = f.timestamp - stride_used(f.stride) * f.ts_scaled;
      end
      f.dts = kind == KIND_RTP ? 16'(f.ts_scaled[15:0] - f.sn) : 16'h0;
      f.did = ipv6 ? 16'h0 : 16'(f.ip_id - f.sn);
      f.mode = comp[2][5:4];
      f.incarnation = comp[3][3:0];

      received = format.crc_index == CRC_INDEX_8 ? 32'(comp[15]) : bytes_long(comp, 12);
      computed = crc_over(outcome.bank, format.crc_index, f, 1'b1, 1'b1, 1'b1);
      if (received != computed) begin
        drop_with(outcome, REASON_DROP_CRC, $sformatf("IR CRC %0h, computed %0h", received,
                                                      computed));
        return;
      end

      profile = profile_of(outcome.bank, int'(outcome.profile));
      if (!length_fits(profile, region, ipv6 ? 40 + int'(f.ip_length) : int'(f.ip_length)))
      begin
        drop_with(outcome, REASON_DROP_LENGTH);
        return;
      end

      key = key_of(f, MODE_DECOMPRESS, int'(outcome.profile), int'(outcome.frame.carrier), cid);
      locations_of(key, location);
      index = lookup(key, location);
      if (index < 0) begin
        index = free_location(location);
        if (index < 0) begin
          pass_with(outcome, REASON_PASS_NO_ROOM);
          return;
        end
        outcome.learned = 1'b1;
      end
      place_key(index, key);
      touch(index, profile.timeout);

      s = unpack_decompressor('0);
      s.state = CONTEXT_FULL;
      take_dynamic(s, f);
      take_references(s, f);
      s.mode_seen = f.mode;
      s.incarnation_seen = f.incarnation;
      decide_pass(outcome, s, profile, 1'b1, f.sn, cid);
      write_state(index, pack_decompressor(s));
      outcome.state_written = 1'b1;
      outcome.note = "IR";
      finish_decompression(outcome, f, index, comp_offset, IR_PREFIX_BYTES + region,
                           format_index, CRC_PASS);
    endfunction

    virtual function void decompress_flow(pmap_expect outcome);
      byte unsigned comp[$];
      format_t format;
      profile_t profile;
      decompressor_state_t s;
      fields_t f;
      key_word_t key;
      key_word_t stored_key;
      int location[WAYS];
      bit [14:0] cid;
      int comp_offset;
      int frame_length;
      bit length_known;
      int packet_type;
      int format_index;
      int header_length;
      int field_bytes;
      int region;
      int index;
      int packet_length;
      logic [31:0] received;

      if (!outcome.phv.comp_valid) begin
        pass_with(outcome, REASON_PASS_PROFILE);
        outcome.note = "no compressed header";
        return;
      end
      for (int i = 0; i < int'(COMP_HDR_BYTES); i++)
        comp.push_back(outcome.phv.comp[8*(int'(COMP_HDR_BYTES)-1-i)+:8]);
      comp_offset = int'(outcome.phv.comp_offset);
      frame_length = outcome.frame.data.size();
      length_known = frame_length <= int'(WINDOW_BYTES);
      cid = {comp[0][6:0], comp[1]};
      packet_type = int'(comp[2][7:6]);
      format_index = int'(comp[2][3:0]);

      // well formed
      if (packet_type == PACKET_UNUSED) begin
        drop_with(outcome, REASON_DROP_FORMAT, "packet type 3");
        return;
      end
      format = format_of(outcome.bank, format_index);
      if (!format_valid(format) || format.packet_type != packet_type) begin
        drop_with(outcome, REASON_DROP_FORMAT, "format entry invalid or of another type");
        return;
      end
      if (packet_type == PACKET_IR) begin
        decompress_ir(outcome, comp, format, format_index, cid, comp_offset);
        return;
      end
      field_bytes = (format_bits(format) + 7) / 8;
      if (packet_type == PACKET_IR_DYN)
        header_length = IR_DYN_FIXED_BYTES + (comp[3][4] ? 2 : 0) +
            (format.crc_index == CRC_INDEX_8 ? 1 : 4);
      else header_length = COMMON_BYTES + field_bytes + (format.carries_length ? 2 : 0);
      if (header_length > int'(COMP_HDR_BYTES) ||
          (length_known && comp_offset + header_length > frame_length)) begin
        drop_with(outcome, REASON_DROP_FORMAT, "header past 32 bytes or the frame end");
        return;
      end
      if (packet_type == PACKET_COMPRESSED && !format.carries_length && !length_known) begin
        drop_with(outcome, REASON_DROP_FORMAT, "no length field and the frame length unknown");
        return;
      end

      // context of the carrier and CID
      key = '0;
      key[KEY_MODE+:2] = MODE_DECOMPRESS;
      key[KEY_CARRIER+:8] = 8'(outcome.frame.carrier);
      key[KEY_CID+:15] = cid;
      locations_of(key, location);
      index = lookup(key, location);
      if (index < 0) begin
        profile = profile_of(outcome.bank, int'(outcome.profile));
        if (profile.feedback_mode != MODE_U)
          decide_element(outcome, FB_STATIC_NACK, profile.feedback_mode, cid, 4'd0, 16'h0);
        drop_with(outcome, REASON_DROP_NO_CTX);
        return;
      end
      stored_key = key_table[index];
      s = unpack_decompressor(state_table[index]);
      f = fields_from_key(stored_key);
      profile = profile_of(outcome.bank, int'(stored_key[KEY_PROFILE+:3]));
      region = region_length(f.kind, f.ipv6);

      // A frame that ends inside the checksum bytes is malformed. That is known only after the
      // lookup, and it still ranks ahead of the length check and the touch.
      if (packet_type == PACKET_COMPRESSED && f.checksum_present) begin
        header_length += 2;
        if (length_known && comp_offset + header_length > frame_length) begin
          drop_with(outcome, REASON_DROP_FORMAT, "UDP checksum bytes past the frame end");
          return;
        end
      end

      // maximum length against the context's profile
      if (packet_type == PACKET_IR_DYN) f.ip_length = bytes_word(comp, 22);
      else if (format.carries_length) f.ip_length = bytes_word(comp, COMMON_BYTES + field_bytes);
      else
        f.ip_length = 16'(region - (f.ipv6 ? 40 : 0) + frame_length - comp_offset - header_length);
      packet_length = f.ipv6 ? 40 + int'(f.ip_length) : int'(f.ip_length);
      if (!length_fits(profile, region, packet_length)) begin
        drop_with(outcome, REASON_DROP_LENGTH);
        return;
      end
      touch(index, profile.timeout);

      if (packet_type == PACKET_IR_DYN) begin
        if (int'(comp[3][7:6]) != f.kind || comp[3][5] != f.ipv6 ||
            (f.kind == KIND_IP_ONLY && comp[3][4])) begin
          if (profile.feedback_mode != MODE_U)
            fail_crc(outcome, index, s, profile, FB_STATIC_NACK, cid);
          drop_with(outcome, REASON_DROP_CTX_STATE, "IR-DYN of another kind or version");
          return;
        end
        if (comp[3][4] != f.checksum_present) begin
          if (profile.feedback_mode != MODE_U)
            fail_crc(outcome, index, s, profile, FB_STATIC_NACK, cid);
          drop_with(outcome, REASON_DROP_CTX_STATE, "IR-DYN UDP checksum flag differs from the key");
          return;
        end
        f.marker = f.kind == KIND_RTP && comp[2][5];
        f.checksum_present = comp[3][4];
        f.padding = comp[3][3];
        f.df = comp[3][2];
        f.tos = comp[4];
        f.ttl = comp[5];
        f.payload_type = comp[6][6:0];
        f.sn = bytes_word(comp, 8);
        f.ip_id = bytes_word(comp, 10);
        f.stride = bytes_word(comp, 12);
        f.ts_scaled = bytes_long(comp, 14);
        f.residue = bytes_long(comp, 18);
        f.udp_checksum = f.checksum_present ? bytes_word(comp, 24) : 16'h0;
        f.dts = f.kind == KIND_RTP ? 16'(f.ts_scaled[15:0] - f.sn) : 16'h0;
        f.did = f.ipv6 ? 16'h0 : 16'(f.ip_id - f.sn);
        f.mode = comp[7][5:4];
        f.incarnation = comp[7][3:0];
        received = format.crc_index == CRC_INDEX_8 ? 32'(comp[header_length-1]) :
            bytes_long(comp, header_length - 4);
        if (received != crc_over(outcome.bank, format.crc_index, f, 1'b1, 1'b1, 1'b1)) begin
          fail_crc(outcome, index, s, profile, FB_STATIC_NACK, cid);
          drop_with(outcome, REASON_DROP_CRC, "IR-DYN CRC");
          return;
        end
        take_dynamic(s, f);
        take_references(s, f);
        s.state = CONTEXT_FULL;
        s.mode_seen = f.mode;
        s.incarnation_seen = f.incarnation;
        decide_pass(outcome, s, profile, 1'b1, f.sn, cid);
        write_state(index, pack_decompressor(s));
        outcome.state_written = 1'b1;
        outcome.note = "IR-DYN";
        finish_decompression(outcome, f, index, comp_offset, header_length, format_index,
                             CRC_PASS);
        return;
      end

      if (s.state != CONTEXT_FULL || ((format.k_ts != 0 || format.carries_marker) &&
                                      f.kind != KIND_RTP) || (format.carries_ip_id && f.ipv6))
      begin
        if (profile.feedback_mode != MODE_U) fail_crc(outcome, index, s, profile, FB_NACK, cid);
        drop_with(outcome, REASON_DROP_CTX_STATE, $sformatf("context state %0d", s.state));
        return;
      end
      decompress_compressed(outcome, comp, format, format_index, index, s, profile, f,
                            header_length, field_bytes, comp_offset, cid);
    endfunction

    function void decompress_compressed(pmap_expect outcome, byte unsigned comp[$],
                                        format_t format, int format_index, int index,
                                        decompressor_state_t s, profile_t profile, fields_t f,
                                        int header_length, int field_bytes, int comp_offset,
                                        bit [14:0] cid);
      candidate_t candidate[4];
      crc_outcome_e verdict[4];
      bit [31:0] sn_bits;
      bit [31:0] ts_bits;
      bit [15:0] ip_id_bits;
      logic [31:0] received;
      int position;
      int width;

      // unpack the bit field
      width = int'(crc_width(format.crc_index));
      position = 8 * COMMON_BYTES;
      sn_bits = take_bits(comp, position, format.k_sn);
      position += format.k_sn;
      ts_bits = format.k_ts != 0 ? take_bits(comp, position, format.k_ts) : '0;
      position += format.k_ts;
      ip_id_bits = format.carries_ip_id ? 16'(take_bits(comp, position, 16)) : '0;
      position += format.carries_ip_id ? 16 : 0;
      received = take_bits(comp, position, width);

      f.marker = format.carries_marker && comp[2][5];
      f.udp_checksum = f.checksum_present ?
          bytes_word(comp, COMMON_BYTES + field_bytes + (format.carries_length ? 2 : 0)) : 16'h0;
      f.padding = s.padding;
      f.df = s.df;
      f.tos = s.tos;
      f.ttl = s.ttl;
      f.payload_type = s.payload_type;
      f.residue = s.residue;
      f.stride = s.stride;

      // candidates in order, the first pass wins
      candidate[0] = decode_candidate(format, sn_bits, ts_bits, ip_id_bits, s.sn_ref, s.ts_ref,
                                      s.dts, s.did, 16'h0, f.kind);
      candidate[1] = decode_candidate(format, sn_bits, ts_bits, ip_id_bits, s.sn_ref, s.ts_ref,
                                      s.dts, s.did, 16'(32'h1 << format.k_sn), f.kind);
      candidate[2] = decode_candidate(format, sn_bits, ts_bits, ip_id_bits, s.sn_ref_previous,
                                      s.ts_ref_previous, s.dts, s.did, 16'h0, f.kind);
      candidate[3] = decode_candidate(format, sn_bits, ts_bits, ip_id_bits, s.sn_ref, s.ts_ref,
                                      s.dts_previous, s.did_previous, 16'h0, f.kind);
      verdict = '{CRC_PASS, CRC_REPAIR_WRAP, CRC_REPAIR_PREV, CRC_REPAIR_STRIDE};
      for (int c = 0; c < 4; c++) begin
        f.sn = candidate[c].sn;
        f.ts_scaled = candidate[c].ts_scaled;
        f.dts = candidate[c].dts;
        f.did = candidate[c].did;
        f.ip_id = candidate[c].ip_id;
        if (received == crc_over(outcome.bank, format.crc_index, f, format.k_ts != 0,
                                 format.carries_length)) begin
          move_references(s, f);
          decide_pass(outcome, s, profile, 1'b0, f.sn, cid);
          write_state(index, pack_decompressor(s));
          outcome.state_written = 1'b1;
          outcome.note = $sformatf("compressed sn %04h", f.sn);
          finish_decompression(outcome, f, index, comp_offset, header_length, format_index,
                               verdict[c]);
          return;
        end
      end
      fail_crc(outcome, index, s, profile, FB_NACK, cid);
      drop_with(outcome, REASON_DROP_CRC, "every candidate failed");
    endfunction
