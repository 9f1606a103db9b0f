  // A plain IP frame on the decompressing carrier has bit 7 of its first byte clear, and this
  // entry sends it on to the strict walk. It is the entry the context programme leaves invalid,
  // which the kinds test takes for a rule of its own.
  localparam int unsigned PARSER_ENTRY_PLAIN = PARSER_ENTRY_IP_END;

  // a long frame under a format without a length field
  localparam int unsigned UNKNOWN_LENGTH_BYTES = WINDOW_BYTES + 64;

  // a runt that ends before the fixed part of an IR-DYN does
  localparam int unsigned IR_DYN_CUT_BYTES = 20;

  int errors_tally[16];

  task automatic program_decomp_errors(int unsigned broken_format);
    pmap_format_t format;
    write_parser_entry(PARSER_ENTRY_PLAIN, parser_rule(1'b1, PARSE_START_COMP, 16'h0000, 16'h8000,
                       LAYER_NONE, LEN_FIXED, 0, PARSE_START_STRICT, 0));

    // a compressed entry with k_sn of zero is not valid
    format = context_format(broken_format);
    format.k_sn = '0;
    write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(broken_format * FORMAT_STRIDE), FORMAT_WORDS,
                256'(pmap_format_word(format)));
    commit_tables();
  endtask

  function automatic int format_crc_bits(int unsigned index);
    pmap_format_t format;
    format = context_format(index);
    return crc_bits_of(format.crc);
  endfunction

  function automatic port_counter_e reason_counter(reason_e reason);
    case (reason)
      REASON_PASS_PROFILE: return CNT_PASS_PROFILE;
      REASON_DROP_NO_CTX: return CNT_DROP_NO_CTX;
      REASON_DROP_FORMAT: return CNT_DROP_FORMAT;
      default: return CNT_DROP_CRC;
    endcase
  endfunction

  function automatic void set_cid(ref byte unsigned data[$], int cid);
    data[0] = {1'b1, 7'(cid >> 8)};
    data[1] = 8'(cid);
  endfunction

  function automatic void flip_bits(ref byte unsigned data[$], int first, int count);
    for (int b = first; b < first + count; b++) data[b/8] = data[b/8] ^ (8'h80 >> (b % 8));
  endfunction

  // the bytes of a port 0 frame, as edited, go to the decompressing carrier
  function automatic ctx_packet errors_send(ctx_packet source, byte unsigned data[$]);
    pmap_frame frame;
    byte unsigned bytes[];
    bytes = new[data.size()];
    foreach (data[i]) bytes[i] = data[i];
    frame = new(1, CARRIER_DECOMPRESS, 1'b1, 0, bytes, source.original.case_name,
                source.original.case_index);
    return ctx_send(frame, source.original);
  endfunction

  // One frame at a time, so the counter of its reason tells which outcome it had.
  task automatic errors_expect(string label, ctx_packet source, byte unsigned data[$],
                               reason_e reason);
    ctx_packet packet;
    port_counter_e counter;
    logic [31:0] previous;
    logic [31:0] current;
    counter = reason_counter(reason);
    read_port_counter(1, counter, previous);
    packet = errors_send(source, data);
    tx_enable = '{1'b1, 1'b1};
    drain(20000);
    read_port_counter(1, counter, current);
    errors_tally[reason]++;
    check(packet.released && packet.dropped,
          $sformatf("%s (%s): released %0b dropped %0b, expected a drop with %s", label,
                    packet.name(), packet.released, packet.dropped, reason.name()));
    check(current == previous + 1,
          $sformatf("%s (%s): %s went from %0d to %0d, expected one more", label, packet.name(),
                    counter.name(), previous, current));
    $display("INFO decompression errors: %s dropped %0b, %s %0d", label, packet.dropped,
             counter.name(), current);
  endtask

  task automatic errors_check_counter(port_counter_e counter, int expected);
    logic [31:0] value;
    read_port_counter(1, counter, value);
    check(value == 32'(expected), $sformatf("port 1 %s %0d, expected %0d", counter.name(), value,
                                            expected));
  endtask

  task automatic test_ctx_decomp_errors();
    pmap_frame frames[$];
    pmap_frame more[$];
    ctx_packet packets[$];
    ctx_packet plain[$];
    ctx_packet ir;
    ctx_packet ir_dyn;
    ctx_packet compressed;
    ctx_packet no_length;
    ctx_packet failing;
    ctx_packet good;
    ctx_packet packet;
    int early[logic [31:0]];
    int late[logic [31:0]];
    bit used_cid[int];
    bit used_format[int];
    byte unsigned data[$];
    pmap_format_t format;
    int unknown_cid;
    int broken;
    int widest;
    int position;

    // contexts through the loopback, the last two packets of every flow held back
    ctx_start("ctx_voice", frames);
    for (int i = frames.size() - 1; i >= 0; i--) begin
      logic [31:0] flow;
      flow = rtp_ssrc(frames[i]);
      if (!late.exists(flow)) late[flow] = i;
      else if (!early.exists(flow)) early[flow] = i;
      else continue;
      ctx_withhold[i] = 1'b1;
    end
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    void'(ctx_check_compressed(packets));
    ctx_feed_in_order();
    void'(ctx_check_loopback());

    // frames to edit, from the compressing side
    ir = null;
    ir_dyn = null;
    compressed = null;
    no_length = null;
    foreach (packets[i]) begin
      packet = packets[i];
      if (!packet.delivered) continue;
      if (packet.packet_type() >= 0) used_cid[packet.wire_cid()] = 1'b1;
      if (packet.withheld) continue;
      format = context_format(int'(packet.meta.format));
      if (packet.packet_type() == int'(PMAP_PACKET_IR) && ir == null) ir = packet;
      if (packet.packet_type() == int'(PMAP_PACKET_IR_DYN) && ir_dyn == null) ir_dyn = packet;
      if (packet.packet_type() == int'(PMAP_PACKET_COMPRESSED)) begin
        if (format.length && compressed == null) compressed = packet;
        if (!format.length && no_length == null) no_length = packet;
      end
    end

    // the flow whose held-back packet has the widest CRC, so a wrong candidate seldom passes
    failing = null;
    good = null;
    widest = 0;
    foreach (early[flow]) begin
      ctx_packet first;
      ctx_packet second;
      first = packets[early[flow]];
      second = packets[late[flow]];
      if (!first.delivered || !second.delivered ||
          first.packet_type() != int'(PMAP_PACKET_COMPRESSED) ||
          second.packet_type() != int'(PMAP_PACKET_COMPRESSED))
        continue;
      if (format_crc_bits(int'(first.meta.format)) > widest) begin
        widest = format_crc_bits(int'(first.meta.format));
        failing = first;
        good = second;
      end
    end
    if (ir == null || ir_dyn == null || compressed == null || no_length == null ||
        failing == null) begin
      fail($sformatf("the loopback left no frame to edit: IR %0b, IR-DYN %0b, compressed %0b, without length %0b, held back %0b",
                     ir != null, ir_dyn != null, compressed != null, no_length != null,
                     failing != null));
      return;
    end

    unknown_cid = 1;
    while (used_cid.exists(unknown_cid)) unknown_cid++;
    used_format[int'(compressed.meta.format)] = 1'b1;
    used_format[int'(no_length.meta.format)] = 1'b1;
    used_format[int'(failing.meta.format)] = 1'b1;
    used_format[int'(good.meta.format)] = 1'b1;
    broken = FORMAT_IR_DYN_WIDE + 1;
    while (used_format.exists(broken)) broken++;
    $display("INFO decompression errors: format %0d made invalid, CID %0d unused, CRC-%0d of %s corrupted",
             broken, unknown_cid, widest, failing.name());
    program_decomp_errors(broken);

    // no compressed-header layer
    for (int i = 0; i < 8; i++)
      plain.push_back(ctx_send(clone_frame(frames[i], 1, CARRIER_DECOMPRESS, 0), frames[i]));
    load_case("ipv6_flows", more);
    foreach (more[i])
      if (i < 16 && more[i].data[0][7:4] == 4'd6 && more[i].data[6] == 8'd17)
        plain.push_back(ctx_send(clone_frame(more[i], 1, CARRIER_DECOMPRESS, 0), more[i]));
    tx_enable = '{1'b1, 1'b1};
    drain(40000);
    foreach (plain[i]) begin
      packet = plain[i];
      check(packet.delivered && packet.meta.mode == MODE_PASS &&
            packet.meta.reason == REASON_PASS_PROFILE && !packet.meta.ctx_valid &&
            packet.meta.format == '0 && packet.meta.crc_outcome == CRC_NOT_CHECKED &&
            packet.same_as_original(),
            $sformatf("plain %s: delivered %0b mode %s reason %s context valid %0b, unchanged %0b",
                      packet.name(), packet.delivered, packet.meta.mode.name(),
                      packet.meta.reason.name(), packet.meta.ctx_valid,
                      packet.same_as_original()));
    end
    errors_tally[REASON_PASS_PROFILE] += plain.size();
    errors_check_counter(CNT_PASS_PROFILE, plain.size());

    // malformed compressed headers
    data = compressed.out;
    data[2] = data[2] | 8'hC0;
    errors_expect("packet type 3", compressed, data, REASON_DROP_FORMAT);
    data = compressed.out;
    data[2] = (data[2] & 8'hF0) | 8'(broken);
    errors_expect("invalid format entry", compressed, data, REASON_DROP_FORMAT);
    data = compressed.out;
    data[2] = (data[2] & 8'hF0) | 8'(FORMAT_IR_DYN);
    errors_expect("compressed type under an IR-DYN entry", compressed, data, REASON_DROP_FORMAT);
    data = ir_dyn.out;
    data[2] = (data[2] & 8'hF0) | (compressed.out[2] & 8'h0F);
    errors_expect("IR-DYN type under a compressed entry", ir_dyn, data, REASON_DROP_FORMAT);
    data = no_length.out;
    while (data.size() < UNKNOWN_LENGTH_BYTES) data.push_back(8'(rng.next()));
    errors_expect("no length field past the header window", no_length, data, REASON_DROP_FORMAT);
    data = ir_dyn.out;
    while (data.size() > IR_DYN_CUT_BYTES) void'(data.pop_back());
    errors_expect("IR-DYN cut inside its header", ir_dyn, data, REASON_DROP_FORMAT);
    data = ir.out;
    data[3] = data[3] | 8'hC0;
    errors_expect("IR of kind 3", ir, data, REASON_DROP_FORMAT);
    data = ir.out;
    data[5] = data[5] ^ 8'h01;
    errors_expect("IR whose SN copy differs from the RTP sequence", ir, data, REASON_DROP_FORMAT);

    // IR CRC, then keys that miss
    data = ir.out;
    data[15] = data[15] ^ 8'hFF;
    errors_expect("IR with a corrupted CRC", ir, data, REASON_DROP_CRC);
    data = ir_dyn.out;
    set_cid(data, unknown_cid);
    errors_expect("IR-DYN of an unknown CID", ir_dyn, data, REASON_DROP_NO_CTX);
    data = compressed.out;
    set_cid(data, unknown_cid);
    errors_expect("compressed packet of an unknown CID", compressed, data, REASON_DROP_NO_CTX);

    // CRC failures on a context, then a good packet of it
    data = ir_dyn.out;
    format = context_format(int'(ir_dyn.meta.format));
    position = 23 + (data[3][4] ? 2 : 0) + (format.crc == PMAP_CRC_8 ? 1 : 4);
    data[position] = data[position] ^ 8'hFF;
    errors_expect("IR-DYN with a corrupted CRC", ir_dyn, data, REASON_DROP_CRC);
    data = failing.out;
    format = context_format(int'(failing.meta.format));
    position = 24 + int'(format.k_sn) + int'(format.k_ts) + (format.ip_id ? 16 : 0);
    flip_bits(data, position, widest);
    errors_expect("compressed packet with a corrupted CRC", failing, data, REASON_DROP_CRC);
    packet = errors_send(good, good.out);
    drain(20000);
    check(packet.delivered && packet.meta.mode == MODE_DECOMPRESS && packet.same_as_original(),
          $sformatf("%s after the CRC failure: delivered %0b mode %s reason %s, rebuilt %0b",
                    packet.name(), packet.delivered, packet.meta.mode.name(),
                    packet.meta.reason.name(), packet.same_as_original()));
    $display("INFO decompression errors: %s after the CRC failure left with %s", packet.name(),
             packet.meta.crc_outcome.name());

    // every pass and drop of port 1 is one of the above
    errors_check_counter(CNT_PASS_PROFILE, errors_tally[REASON_PASS_PROFILE]);
    errors_check_counter(CNT_DROP_FORMAT, errors_tally[REASON_DROP_FORMAT]);
    errors_check_counter(CNT_DROP_CRC, errors_tally[REASON_DROP_CRC]);
    errors_check_counter(CNT_DROP_NO_CTX, errors_tally[REASON_DROP_NO_CTX]);
    errors_check_counter(CNT_DROP_PARSE, 0);
    errors_check_counter(CNT_DROP_TRUNC, 0);
    errors_check_counter(CNT_DROP_LENGTH, 0);
    errors_check_counter(CNT_DROP_CTX_STATE, 0);
    errors_check_counter(CNT_TX_DECOMPRESS, ctx_fed.size() + 1);
  endtask

  // The length carriers loop in with open limits, and then each held-back compressed packet of
  // the flows that carry their length is sent alone under a limit set around its own length,
  // whole or cut one byte behind the length field. The model gives every outcome.
  localparam int unsigned ORDER_LEAD_ROUNDS = 4;
  localparam int unsigned ORDER_OPEN_PACKET = 1500;
  localparam int unsigned ORDER_OPEN_HEADER = 255;
  localparam int unsigned ORDER_CASES = 12;

  typedef enum int {
    ORDER_WITHIN,
    ORDER_AT,
    ORDER_OVER
  } order_limit_e;

  task automatic order_limit(int unsigned max_packet);
    write_profile(PROFILE_LENGTH_SHORT, length_profile(ORDER_OPEN_PACKET, ORDER_OPEN_HEADER));
    write_profile(PROFILE_LENGTH_LONG, length_profile(max_packet, ORDER_OPEN_HEADER));
    commit_tables();
  endtask

  function automatic pmap_expect order_prediction(pmap_frame frame);
    for (int i = admitted[1].size() - 1; i >= 0; i--)
      if (admitted[1][i].frame == frame) return admitted[1][i].chosen;
    return null;
  endfunction

  function automatic int order_header_bytes(pmap_format_t format);
    return 3 + (int'(format.k_sn) + int'(format.k_ts) + (format.ip_id ? 16 : 0) +
                crc_bits_of(format.crc) + 7) / 8 + (format.length ? 2 : 0);
  endfunction

  task automatic test_decomp_order();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_packet held[int][$];
    int context_of[int];
    bit flag_seen[2];
    int sent;
    int flows;
    ctx_start("ctx_decomp_length", frames);
    program_lengths();
    order_limit(ORDER_OPEN_PACKET);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 90, 4);
    ctx_stream = 1'b1;

    // contexts from the first rounds, the rest of the carried flows held back
    foreach (frames[i])
      if (frames[i].carrier == CARRIER_LENGTH_LONG &&
          i / int'(LENGTH_FLOWS) >= int'(ORDER_LEAD_ROUNDS))
        ctx_withhold[i] = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());
    foreach (packets[i]) begin
      int flow;
      flow = i % int'(LENGTH_FLOWS);
      if (packets[i].frame.carrier != CARRIER_LENGTH_LONG || !packets[i].delivered) continue;
      if (packets[i].withheld) held[flow].push_back(packets[i]);
      else if (packets[i].peer != null && packets[i].peer.delivered &&
               packets[i].peer.meta.mode == MODE_DECOMPRESS)
        context_of[flow] = int'(packets[i].peer.meta.ctx_id);
    end

    sent = 0;
    flows = 0;
    foreach (held[flow]) begin
      bit flag;
      int next;
      if (!context_of.exists(flow)) begin
        fail($sformatf("carried flow %0d has no context at the far end", flow));
        continue;
      end
      flag = flag_of(held[flow][0].original);
      flag_seen[flag] = 1'b1;
      flows++;
      next = 0;

      for (int cut = 0; cut < 2; cut++)
        for (int limit = ORDER_WITHIN; limit <= ORDER_OVER; limit++) begin
          ctx_packet probe;
          ctx_packet follower;
          ctx_packet packet;
          pmap_expect expected;
          pmap_format_t format;
          pmap_frame frame;
          order_limit_e bound;
          logic [31:0] readout_before[$];
          logic [31:0] readout_after[$];
          logic [31:0] format_drops[2];
          logic [31:0] length_drops[2];
          logic [31:0] decompressed[2];
          byte unsigned bytes[];
          int length;
          string label;

          // the next compressed packet with a length field, and the one behind it
          probe = null;
          while (next + 1 < held[flow].size() && probe == null) begin
            packet = held[flow][next++];
            format = context_format(int'(packet.meta.format));
            if (packet.packet_type() == int'(PMAP_PACKET_COMPRESSED) && format.length)
              probe = packet;
          end
          bound = order_limit_e'(limit);
          if (cut != 0) label = "cut inside the checksum";
          else label = "whole";
          label = $sformatf("checksum flag %0b, %s, length %s", flag, label, bound.name());
          if (probe == null) begin
            fail({label, ": no held-back compressed packet with a length field"});
            continue;
          end
          follower = held[flow][next++];

          length = int'(frame_word(probe.original, 2));
          order_limit(limit == ORDER_WITHIN ? length + 1 : limit == ORDER_AT ? length :
                      length - 1);
          context_words(context_of[flow], readout_before);
          read_port_counter(1, CNT_DROP_FORMAT, format_drops[0]);
          read_port_counter(1, CNT_DROP_LENGTH, length_drops[0]);
          read_port_counter(1, CNT_TX_DECOMPRESS, decompressed[0]);

          // A cut frame has no case line, because its rebuilt frame is not the original.
          bytes = new[cut != 0 ? order_header_bytes(format) + 1 : probe.out.size()];
          foreach (bytes[i]) bytes[i] = probe.out[i];
          frame = new(1, CARRIER_LENGTH_FAR_LONG, 1'b1, 0, bytes, probe.original.case_name,
                      cut != 0 ? -1 : probe.original.case_index);
          packet = ctx_send(frame, probe.original);
          tx_enable = '{1'b1, 1'b1};
          drain(20000);
          sent++;

          expected = order_prediction(frame);
          if (expected == null) begin
            fail({label, ": the probe was never admitted and settled"});
            continue;
          end
          read_port_counter(1, CNT_DROP_FORMAT, format_drops[1]);
          read_port_counter(1, CNT_DROP_LENGTH, length_drops[1]);
          read_port_counter(1, CNT_TX_DECOMPRESS, decompressed[1]);
          $display("INFO decompression order: %s (%s, IP length %0d): model %s, seen %s",
                   label, probe.name(), length, expected.describe(),
                   !packet.released ? "no release" : packet.dropped ? "a drop" :
                   $sformatf("mode %s reason %s", packet.meta.mode.name(),
                             packet.meta.reason.name()));
          check(packet.released && packet.dropped == expected.drop,
                $sformatf("%s: released %0b dropped %0b, the model gives %s", label,
                          packet.released, packet.dropped, expected.describe()));
          check(format_drops[1] - format_drops[0] ==
                    32'(expected.drop && expected.meta.reason == REASON_DROP_FORMAT) &&
                length_drops[1] - length_drops[0] ==
                    32'(expected.drop && expected.meta.reason == REASON_DROP_LENGTH) &&
                decompressed[1] - decompressed[0] == 32'(!expected.drop),
                $sformatf("%s: CNT_DROP_FORMAT +%0d, CNT_DROP_LENGTH +%0d, CNT_TX_DECOMPRESS +%0d, the model gives %s",
                          label, format_drops[1] - format_drops[0],
                          length_drops[1] - length_drops[0], decompressed[1] - decompressed[0],
                          expected.describe()));

          // a dropped probe leaves its context as it was
          context_words(context_of[flow], readout_after);
          if (expected.drop)
            foreach (readout_after[w])
              check(readout_after[w] == readout_before[w],
                    $sformatf("%s: context %0d word %0d is %08h after the drop, %08h before",
                              label, context_of[flow], w, readout_after[w], readout_before[w]));

          order_limit(ORDER_OPEN_PACKET);
          bytes = new[follower.out.size()];
          foreach (bytes[i]) bytes[i] = follower.out[i];
          frame = new(1, CARRIER_LENGTH_FAR_LONG, 1'b1, 0, bytes, follower.original.case_name,
                      follower.original.case_index);
          packet = ctx_send(frame, follower.original);
          tx_enable = '{1'b1, 1'b1};
          drain(20000);
          check(packet.delivered && packet.meta.mode == MODE_DECOMPRESS &&
                packet.same_as_original(),
                $sformatf("%s: %s behind the probe delivered %0b mode %s reason %s, rebuilt %0b",
                          label, follower.name(), packet.delivered, packet.meta.mode.name(),
                          packet.meta.reason.name(), packet.same_as_original()));
        end
    end

    check(flows == 2 && flag_seen[0] && flag_seen[1],
          $sformatf("%0d carried flows, checksum flags seen %0b%0b", flows, flag_seen[1],
                    flag_seen[0]));
    check(sent == int'(ORDER_CASES), $sformatf("%0d of %0d probes sent", sent, ORDER_CASES));
  endtask
