    // compressor start state for a learning packet or a freshly inserted entry
    static function compressor_state_t start_state(fields_t f, int loss_window,
                                                   bit [15:0] refresh_time,
                                                   bit [3:0] incarnation);
      compressor_state_t s;
      s.state = CONTEXT_NONE;
      s.update_repeat = loss_window;
      s.offset_repeat = 0;
      s.block_count = 0;
      s.refresh_count = '0;
      s.last_refresh = refresh_time;
      s.sn_low = f.sn;
      s.sn_high = f.sn;
      s.sn_low_previous = f.sn;
      s.sn_high_previous = f.sn;
      s.ts_low = f.ts_scaled;
      s.ts_high = f.ts_scaled;
      s.ts_low_previous = f.ts_scaled;
      s.ts_high_previous = f.ts_scaled;
      s.df = f.df;
      s.padding = f.padding;
      s.checksum_present = f.checksum_present;
      s.payload_type = f.payload_type;
      s.tos = f.tos;
      s.ttl = f.ttl;
      s.residue_or_sn = f.kind == KIND_RTP ? f.residue[15:0] : f.sn;
      s.dts = f.dts;
      s.did = f.did;
      s.mode = MODE_U;
      s.incarnation = incarnation;
      s.pending_sn = f.sn;
      s.unacknowledged = 0;
      s.highest_sent = f.sn;
      return s;
    endfunction

    function compressor_state_t load_compressor(int index);
      return unpack_compressor(state_table[index]);
    endfunction

    function void store_compressor(int index, compressor_state_t s);
      write_state(index, pack_compressor(s));
    endfunction

    static function bit dynamic_change(compressor_state_t s, fields_t f);
      return s.df != f.df || s.padding != f.padding || s.checksum_present != f.checksum_present ||
          s.payload_type != f.payload_type || s.tos != f.tos || s.ttl != f.ttl ||
          (f.kind == KIND_RTP && s.residue_or_sn != f.residue[15:0]);
    endfunction

    // serial order over 16 bits for SN and 32 bits for TS_scaled
    static function bit field_above(bit [31:0] b, bit [31:0] a, bit timestamp);
      return timestamp ? serial_above_long(b, a) : serial_above(b[15:0], a[15:0]);
    endfunction

    // lowest and highest over the previous block and a started current block
    static function void conservative_range(compressor_state_t s, bit timestamp,
                                            output bit [31:0] low, output bit [31:0] high);
      bit [31:0] current_low;
      bit [31:0] current_high;
      low = timestamp ? s.ts_low_previous : 32'(s.sn_low_previous);
      high = timestamp ? s.ts_high_previous : 32'(s.sn_high_previous);
      current_low = timestamp ? s.ts_low : 32'(s.sn_low);
      current_high = timestamp ? s.ts_high : 32'(s.sn_high);
      if (s.block_count == 0) return;
      if (field_above(low, current_low, timestamp)) low = current_low;
      if (field_above(current_high, high, timestamp)) high = current_high;
    endfunction

    // the current block of both fields becomes the previous one
    static function void rotate_blocks(ref compressor_state_t s);
      s.sn_low_previous = s.sn_low;
      s.sn_high_previous = s.sn_high;
      s.ts_low_previous = s.ts_low;
      s.ts_high_previous = s.ts_high;
      s.block_count = 0;
    endfunction

    static function bit sn_past_highest(compressor_state_t s, bit [15:0] sn);
      return 16'(sn - s.highest_sent - 16'h1) < 16'h8000;
    endfunction

    // A change may come with an SN at or below the highest sent, so the pending SN never goes
    // back to a packet sent before the change.
    static function bit [15:0] change_pending_sn(compressor_state_t s, bit [15:0] sn);
      if (sn_past_highest(s, sn)) return sn;
      return 16'(s.highest_sent + 16'h1);
    endfunction

    static function void join_block(ref bit [31:0] low, ref bit [31:0] high,
                                    input bit [31:0] value, input bit fresh,
                                    input bit timestamp);
      if (fresh) begin
        low  = value;
        high = value;
        return;
      end
      if (field_above(value, high, timestamp)) high = value;
      if (field_above(low, value, timestamp)) low = value;
    endfunction

    // the lengths the far end infers from a frame that ends inside the window
    function bit lengths_inferable(pmap_expect outcome, fields_t f, int ip_offset);
      int frame_length;
      int ip_packet;
      frame_length = outcome.frame.data.size();
      if (frame_length > int'(WINDOW_BYTES)) return 1'b0;
      ip_packet = frame_length - ip_offset;
      if (f.ipv6) return int'(f.ip_length) == ip_packet - 40;
      return int'(f.ip_length) == ip_packet;
    endfunction

    // first fitting compressed format in index order, or -1
    function int choose_format(pmap_expect outcome, profile_t profile, compressor_state_t s,
                               fields_t f, bit inferable);
      bit [31:0] sn_low;
      bit [31:0] sn_high;
      bit [31:0] ts_low;
      bit [31:0] ts_high;
      conservative_range(s, 1'b0, sn_low, sn_high);
      conservative_range(s, 1'b1, ts_low, ts_high);
      for (int index = 0; index < int'(FORMATS); index++) begin
        format_t format;
        bit carries_ts;
        format = format_of(outcome.bank, index);
        carries_ts = format.k_ts != 0;
        if (!profile.format_mask[index]) continue;
        if (format.packet_type != PACKET_COMPRESSED || !format_valid(format)) continue;
        if ((carries_ts || format.carries_marker) && f.kind != KIND_RTP) continue;
        if (format.carries_ip_id && f.ipv6) continue;
        if (format.k_sn < profile.min_sn_width) continue;
        if (carries_ts && format.k_ts < 32 && format.k_ts < profile.min_ts_width) continue;
        if (format.k_sn < 16 &&
            !width_fits(f.sn, sn_low[15:0], sn_high[15:0], format.k_sn, format.p_sn))
          continue;
        if (carries_ts && format.k_ts < 32 &&
            !width_fits_long(f.ts_scaled, ts_low, ts_high, format.k_ts,
                             sign_extend(format.p_ts)))
          continue;

        // The far end rebuilds an implied TS_scaled from (SN + DTS) in 16 bits around its own
        // reference, so a jump by a multiple of 2^16 would pass the CRC with the wrong value.
        if (f.kind == KIND_RTP && !carries_ts &&
            (f.dts != s.dts || !width_fits_long(f.ts_scaled, ts_low, ts_high, 16, 32'd32768)))
          continue;

        if (s.offset_repeat != 0 &&
            ((f.kind == KIND_RTP && !carries_ts) || (!f.ipv6 && !format.carries_ip_id)))
          continue;
        if (f.marker && !format.carries_marker) continue;
        if (!format.carries_length && !inferable) continue;
        return index;
      end
      return -1;
    endfunction

    function void ir_header(ref byte unsigned header[$], input pmap_expect outcome,
                            input profile_t profile, input fields_t f, input int index);
      format_t format;
      logic [31:0] crc;
      bit rtp;
      rtp = f.kind == KIND_RTP;
      format = format_of(outcome.bank, profile.ir_format);
      crc = crc_over(outcome.bank, format.crc_index, f, 1'b1, 1'b1, 1'b1);
      if (format.crc_index == CRC_INDEX_8) crc = 32'(crc[7:0]);
      common_bytes(header, index, PACKET_IR, 1'b0, profile.ir_format);
      header[2][5:4] = f.mode;
      header.push_back({2'(f.kind), f.ipv6, 1'b0, f.incarnation});
      push_word(header, f.sn);
      push_word(header, rtp ? f.stride : 16'h0);
      push_long(header, rtp ? f.ts_scaled : 32'h0);
      push_long(header, crc);
    endfunction

    function void ir_dyn_header(ref byte unsigned header[$], input pmap_expect outcome,
                                input profile_t profile, input fields_t f, input int index);
      format_t format;
      logic [31:0] crc;
      bit rtp;
      rtp = f.kind == KIND_RTP;
      format = format_of(outcome.bank, profile.ir_dyn_format);
      crc = crc_over(outcome.bank, format.crc_index, f, 1'b1, 1'b1, 1'b1);
      common_bytes(header, index, PACKET_IR_DYN, f.marker, profile.ir_dyn_format);
      header.push_back({2'(f.kind), f.ipv6, f.checksum_present, f.padding, f.df, 2'b0});
      header.push_back(f.tos);
      header.push_back(f.ttl);
      header.push_back({1'b0, f.payload_type});
      header.push_back({2'b0, f.mode, f.incarnation});
      push_word(header, f.sn);
      push_word(header, f.ipv6 ? 16'h0 : f.ip_id);
      push_word(header, rtp ? f.stride : 16'h0);
      push_long(header, rtp ? f.ts_scaled : 32'h0);
      push_long(header, rtp ? f.residue : 32'h0);
      push_word(header, f.ip_length);
      if (f.checksum_present) push_word(header, f.udp_checksum);
      if (format.crc_index == CRC_INDEX_8) header.push_back(crc[7:0]);
      else push_long(header, crc);
    endfunction

    function void compressed_header(ref byte unsigned header[$], input pmap_expect outcome,
                                    input int format_index, input fields_t f,
                                    input compressor_state_t s, input int index);
      format_t format;
      logic [31:0] crc;
      bit bits[$];
      format = format_of(outcome.bank, format_index);
      if (!format.carries_marker) f.marker = 1'b0;
      crc = crc_over(outcome.bank, format.crc_index, f, format.k_ts != 0, format.carries_length);
      common_bytes(header, index, PACKET_COMPRESSED, f.marker, format_index);
      push_bits(bits, 32'(f.sn), format.k_sn);
      if (format.k_ts != 0) push_bits(bits, f.ts_scaled, format.k_ts);
      if (format.carries_ip_id) push_bits(bits, 32'(f.ip_id), 16);
      push_bits(bits, crc, int'(crc_width(format.crc_index)));
      while (bits.size() % 8 != 0) bits.push_back(1'b0);
      for (int i = 0; i < bits.size(); i += 8) begin
        byte unsigned value;
        for (int b = 0; b < 8; b++) value[7-b] = bits[i+b];
        header.push_back(value);
      end
      if (format.carries_length) push_word(header, f.ip_length);
      if (s.checksum_present) push_word(header, f.udp_checksum);
    endfunction

    static function void common_bytes(ref byte unsigned header[$], input int index,
                                      input int packet_type, input bit marker,
                                      input int format_index);
      ctx_id_t id;
      id = context_id(index);
      header.delete();
      header.push_back({1'b1, id[14:8]});
      header.push_back(id[7:0]);
      header.push_back({2'(packet_type), marker, 1'b0, 4'(format_index)});
    endfunction

    virtual function void compress_flow(pmap_expect outcome);
      profile_t profile;
      fields_t f;
      compressor_state_t s;
      compressor_state_t found;
      byte unsigned header[$];
      int location[WAYS];
      key_word_t key;
      string why;
      int fit;
      int ip_offset;
      int region;
      int packet_length;
      int index;
      int format_index;
      int packet_type;
      bit learned;
      bit start;
      bit refresh_due;
      bit carries_offsets;
      bit reliable;
      bit unacknowledged_limit;
      bit [15:0] change_pending;

      // profile and its IR and IR-DYN entries
      profile = profile_of(outcome.bank, int'(outcome.profile));
      if (profile.kind == KIND_INVALID || profile.loss_window == 0 ||
          format_of(outcome.bank, profile.ir_format).packet_type != PACKET_IR ||
          !format_valid(format_of(outcome.bank, profile.ir_format)) ||
          format_of(outcome.bank, profile.ir_dyn_format).packet_type != PACKET_IR_DYN ||
          !format_valid(format_of(outcome.bank, profile.ir_dyn_format))) begin
        pass_with(outcome, REASON_PASS_PROFILE);
        outcome.note = "invalid profile";
        return;
      end

      // IPv6 extension header, ahead of the profile fit
      if (profile.ipv6 && outcome.phv.ip_valid && outcome.phv.ip.version6 &&
          ipv6_extension_header(outcome.phv.ip.protocol)) begin
        pass_with(outcome, REASON_PASS_EXTENSION);
        outcome.note = "IPv6 extension header";
        return;
      end

      fit = profile_fit(outcome, profile.kind, profile.ipv6, why);
      if (fit == 2) begin
        not_predicted(outcome, why);
        return;
      end
      if (fit == 1) begin
        pass_with(outcome, REASON_PASS_PROFILE);
        outcome.note = why;
        return;
      end

      // maximum length, before any write
      ip_offset = int'(outcome.phv.ip_offset);
      region = region_length(profile.kind, profile.ipv6);
      packet_length = profile.ipv6 ? 40 + int'(outcome.phv.ip.length) : int'(outcome.phv.ip.length);
      if (!length_fits(profile, int'(outcome.phv.header_length) - ip_offset, packet_length)) begin
        drop_with(outcome, REASON_DROP_LENGTH);
        return;
      end

      // lookup and learning
      f = packet_fields(outcome, profile.kind, profile.ipv6, profile.stride);
      key = key_of(f, MODE_COMPRESS, int'(outcome.profile), int'(outcome.frame.carrier), '0);
      key &= match_mask(key);
      locations_of(key, location);
      index = lookup(key, location);
      learned = 1'b0;
      if (index < 0) begin
        index = free_location(location);
        if (index < 0) begin
          pass_with(outcome, REASON_PASS_NO_ROOM);
          return;
        end
        learned = 1'b1;
        place_key(index, key);
      end
      touch(index, profile.timeout);
      outcome.learned = learned;

      // sequence fields and offsets
      found = load_compressor(index);
      start = learned || (found.state == CONTEXT_NONE && found.update_repeat == 0);
      if (profile.kind != KIND_RTP) f.sn = start ? 16'h0 : 16'(found.residue_or_sn + 1);
      f.dts = profile.kind == KIND_RTP ? 16'(f.ts_scaled[15:0] - f.sn) : 16'h0;
      f.did = profile.ipv6 ? 16'h0 : 16'(f.ip_id - f.sn);
      if (start)
        s = start_state(f, profile.loss_window, outcome.frame.tod_sample[31:16],
                        next_incarnation(found.incarnation));
      else s = found;
      found = s;
      reliable = s.mode == MODE_R;

      // changes and refresh
      change_pending = change_pending_sn(s, f.sn);
      if (dynamic_change(s, f)) begin
        s.update_repeat = profile.loss_window;
        if (s.state == CONTEXT_FULL) s.state = CONTEXT_STATIC;
        s.pending_sn = change_pending;
        s.unacknowledged = 0;
      end

      // The far end takes the checksum flag from an IR only, so a change of it restarts the IRs.
      if (s.checksum_present != f.checksum_present) s.state = CONTEXT_NONE;
      if (s.dts != f.dts || s.did != f.did) begin
        s.offset_repeat = profile.loss_window;
        s.pending_sn = change_pending;
      end
      f.mode = 2'(s.mode);
      f.incarnation = s.incarnation;
      refresh_due = (profile.refresh_packets != 0 &&
                     (s.refresh_count == 0 || int'(s.refresh_count) >= profile.refresh_packets)) ||
          (profile.refresh_time != 0 &&
           int'(16'(outcome.frame.tod_sample[31:16] - s.last_refresh)) >= profile.refresh_time);

      // packet type and header
      format_index = -1;
      if (s.state == CONTEXT_NONE || refresh_due) packet_type = PACKET_IR;
      else if (s.state == CONTEXT_STATIC) packet_type = PACKET_IR_DYN;
      else begin
        format_index = choose_format(outcome, profile, s, f,
                                     lengths_inferable(outcome, f, ip_offset));
        packet_type = format_index < 0 ? PACKET_IR_DYN : PACKET_COMPRESSED;
      end
      case (packet_type)
        PACKET_IR: begin
          ir_header(header, outcome, profile, f, index);
          for (int i = 0; i < region; i++) header.push_back(frame_byte(outcome, ip_offset + i));
          format_index = profile.ir_format;
        end
        PACKET_IR_DYN: begin
          ir_dyn_header(header, outcome, profile, f, index);
          format_index = profile.ir_dyn_format;
        end
        default: compressed_header(header, outcome, format_index, f, s, index);
      endcase

      // context update
      unacknowledged_limit = reliable && s.state == CONTEXT_FULL &&
          s.unacknowledged == UNACK_LIMIT;
      begin
        bit [31:0] sn_low;
        bit [31:0] sn_high;
        sn_low = 32'(s.sn_low);
        sn_high = 32'(s.sn_high);
        join_block(sn_low, sn_high, 32'(f.sn), s.block_count == 0, 1'b0);
        s.sn_low = sn_low[15:0];
        s.sn_high = sn_high[15:0];
      end
      join_block(s.ts_low, s.ts_high, f.ts_scaled, s.block_count == 0, 1'b1);
      if (sn_past_highest(s, f.sn)) s.highest_sent = f.sn;
      if (!reliable) begin
        s.block_count++;
        if (s.block_count >= profile.loss_window) rotate_blocks(s);
      end else if (s.block_count < profile.loss_window) s.block_count++;
      s.df = f.df;
      s.padding = f.padding;
      s.checksum_present = f.checksum_present;
      s.payload_type = f.payload_type;
      s.tos = f.tos;
      s.ttl = f.ttl;
      s.residue_or_sn = profile.kind == KIND_RTP ? f.residue[15:0] : f.sn;
      s.dts = f.dts;
      s.did = f.did;
      if (profile.refresh_packets == 0) s.refresh_count = '0;
      else s.refresh_count = int'(s.refresh_count) + 1 >= profile.refresh_packets ? '0 :
          16'(s.refresh_count + 1);
      if (packet_type == PACKET_IR) s.last_refresh = outcome.frame.tod_sample[31:16];
      if (!reliable && packet_type != PACKET_COMPRESSED && s.update_repeat != 0) begin
        s.update_repeat--;
        if (s.update_repeat == 0) s.state = CONTEXT_FULL;
      end
      carries_offsets = packet_type != PACKET_COMPRESSED;
      if (packet_type == PACKET_COMPRESSED) begin
        format_t format;
        format = format_of(outcome.bank, format_index);
        carries_offsets = (profile.kind != KIND_RTP || format.k_ts != 0) &&
            (profile.ipv6 || format.carries_ip_id);
      end
      if (!reliable && carries_offsets && s.offset_repeat != 0) s.offset_repeat--;

      // unacknowledged packets and the limits of R
      if (s.unacknowledged < UNACK_LIMIT) s.unacknowledged++;
      if (unacknowledged_limit) begin
        s.state = CONTEXT_STATIC;
        s.sn_low = f.sn;
        s.sn_high = f.sn;
        s.ts_low = f.ts_scaled;
        s.ts_high = f.ts_scaled;
        rotate_blocks(s);
        s.update_repeat = profile.loss_window;
        s.pending_sn = 16'(s.highest_sent + 16'h1);
        s.unacknowledged = 0;
      end else if (reliable && s.state == CONTEXT_STATIC &&
                   s.unacknowledged == 2 * profile.loss_window) begin
        s.state = CONTEXT_NONE;
        s.update_repeat = profile.loss_window;
      end

      // growth against the reservation
      splice(outcome, ip_offset, header, ip_offset + region);
      if ((outcome.data.size() + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES) >
          reserved_beats(outcome)) begin
        pass_with(outcome, REASON_PASS_GROWTH, index);
        if (learned) begin
          store_compressor(index, found);
          outcome.state_written = 1'b1;
        end
        return;
      end

      store_compressor(index, s);
      outcome.state_written = 1'b1;
      outcome.meta = '0;
      outcome.meta.mode = MODE_COMPRESS;
      outcome.meta.reason = REASON_NONE;
      outcome.meta.ctx_valid = 1'b1;
      outcome.meta.ctx_id = context_id(index);
      outcome.meta.format = FORMAT_W'(format_index);
      outcome.meta.crc_outcome = CRC_NOT_CHECKED;
      outcome.meta.length_mismatch = outcome.frame.data.size() != ip_offset + packet_length;
      case (packet_type)
        PACKET_IR: outcome.note = "IR";
        PACKET_IR_DYN: outcome.note = "IR-DYN";
        default: outcome.note = "compressed";
      endcase
      outcome.note = $sformatf("%s format %0d sn %04h", outcome.note, format_index, f.sn);
    endfunction
