  // carriers of the mixed-mode programme besides 1, 2, 20 and 21
  localparam int unsigned CARRIER_DECOMPRESS_DEFAULT = 26;
  localparam int unsigned CARRIER_COMPRESS_DEFAULT = 27;

  // takes the place of the first rule of the IP-only start state, which no carrier uses here
  localparam int unsigned PARSER_ENTRY_MIXED_PLAIN = 6;

  // classifier entries taken from the default programme, and its catch-all
  localparam int unsigned CLASS_MIXED_IP_ONLY_IPV6 = 0;
  localparam int unsigned CLASS_MIXED_UDP_ON_DECOMPRESS = 1;
  localparam int unsigned CLASS_MIXED_PASS = 2;

  // UDP to these destination ports on carrier 20 is passed by its classifier entry
  localparam logic [15:0] PASS_PORT_BASE = 16'hA000;
  localparam logic [15:0] PASS_PORT_MASK = 16'hF000;

  // one compressed format with CRC-32, the only format of the IPv6 IP-only profile
  localparam int unsigned FORMAT_MIXED_CRC32 = 6;

  // every compressing profile takes a loss window that covers the longest loss burst
  localparam int unsigned MIXED_LOSS_WINDOW = LOSS_BURST_MAX + 1;

  function automatic pmap_format_t mixed_format(int unsigned index);
    if (index == FORMAT_MIXED_CRC32)
      return pmap_compressed_format(8, 0, PMAP_CRC_32, 1'b0, 1'b0, 1'b1);
    return kinds_format(index);
  endfunction

  // a loss window of zero keeps each profile's own
  function automatic pmap_profile_t mixed_profile(int unsigned index, int unsigned loss_window);
    pmap_profile_t profile;
    profile = kinds_profile(index);
    if (index == PROFILE_IP_ONLY_IPV6) profile.format_mask = format_mask('{FORMAT_MIXED_CRC32});
    if (loss_window != 0) profile.loss_window = 5'(loss_window);
    return profile;
  endfunction

  // The kinds programme, then: plain IP on a compressed-header start state goes on to the strict
  // walk, and the catch-all is cleared so a class miss takes the carrier's own mode.
  task automatic program_mixed(int unsigned loss_window);
    class_key_t key;
    class_key_t mask;
    program_context();
    program_kinds();

    write_parser_entry(PARSER_ENTRY_MIXED_PLAIN, parser_rule(1'b1, PARSE_START_COMP, 16'h0000,
                       16'h8000, LAYER_NONE, LEN_FIXED, 0, PARSE_START_STRICT, 0));
    write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(FORMAT_MIXED_CRC32 * FORMAT_STRIDE), FORMAT_WORDS,
                256'(pmap_format_word(mixed_format(FORMAT_MIXED_CRC32))));
    foreach (KINDS_PROFILES[i])
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(KINDS_PROFILES[i] * PROFILE_STRIDE),
                  PROFILE_WORDS,
                  256'(pmap_profile_word(mixed_profile(KINDS_PROFILES[i], loss_window))));

    write_carrier(CARRIER_DECOMPRESS_DEFAULT,
                  carrier_word(1'b1, MODE_DECOMPRESS, PROFILE_VOICE, PARSE_START_COMP,
                               DECOMPRESS_GROWTH));
    write_carrier(CARRIER_COMPRESS_DEFAULT,
                  carrier_word(1'b1, MODE_COMPRESS, PROFILE_IP_ONLY_IPV4, PARSE_START_STRICT,
                               COMPRESS_GROWTH));

    // IPv6 on the IP-only carrier, IPv4 left to the carrier
    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_COMPRESS_DEFAULT);
    mask.carrier = '1;
    key.ip_version6 = 1'b1;
    mask.ip_version6 = 1'b1;
    write_class_entry(CLASS_MIXED_IP_ONLY_IPV6, key, mask, 1'b1, MODE_COMPRESS,
                      PROFILE_IP_ONLY_IPV6);

    // IPv4 UDP compressed on the decompressing carrier, compressed headers left to the carrier
    key.carrier = CARRIER_W'(CARRIER_DECOMPRESS_DEFAULT);
    key.ip_version6 = 1'b0;
    key.protocol = 8'd17;
    mask.protocol = '1;
    key.dst_port = UDP_PORT_BASE;
    mask.dst_port = UDP_PORT_MASK;
    write_class_entry(CLASS_MIXED_UDP_ON_DECOMPRESS, key, mask, 1'b1, MODE_COMPRESS,
                      PROFILE_UDP_IPV4);

    // one UDP port range passed on the compressing carrier
    key.carrier = CARRIER_W'(CARRIER_COMPRESS);
    mask.ip_version6 = 1'b0;
    key.dst_port = PASS_PORT_BASE;
    mask.dst_port = PASS_PORT_MASK;
    write_class_entry(CLASS_MIXED_PASS, key, mask, 1'b1, MODE_PASS, PROFILE_UDP_IPV4);

    write_class_entry(CLASS_CATCH_ALL, '0, '0, 1'b0, MODE_COMPRESS, 7);
    commit_tables();
  endtask

  // what each flow of the mixed case is built for
  function automatic bit mixed_ipv6(pmap_frame frame);
    return frame.data[0][7:4] == 4'd6;
  endfunction

  function automatic logic [15:0] mixed_dst_port(pmap_frame frame);
    return frame_word(frame, mixed_ipv6(frame) ? 42 : ip_header_bytes(frame) + 2);
  endfunction

  function automatic logic [7:0] mixed_protocol(pmap_frame frame);
    return mixed_ipv6(frame) ? frame.data[6] : frame.data[9];
  endfunction

  function automatic bit mixed_passed(pmap_frame frame);
    return frame.carrier == CARRIER_PASS_PORT0 || frame.carrier == CARRIER_PASS_PORT1 ||
        (frame.carrier == CARRIER_COMPRESS && mixed_protocol(frame) == 8'd17 &&
         (mixed_dst_port(frame) & PASS_PORT_MASK) == PASS_PORT_BASE);
  endfunction

  function automatic int unsigned mixed_frame_profile(pmap_frame frame);
    bit ipv6;
    ipv6 = mixed_ipv6(frame);
    if (frame.carrier == CARRIER_COMPRESS_DEFAULT)
      return ipv6 ? PROFILE_IP_ONLY_IPV6 : PROFILE_IP_ONLY_IPV4;
    if (frame.carrier == CARRIER_DECOMPRESS_DEFAULT) return PROFILE_UDP_IPV4;
    if ((mixed_dst_port(frame) & UDP_PORT_MASK) == UDP_PORT_BASE)
      return ipv6 ? PROFILE_UDP_IPV6 : PROFILE_UDP_IPV4;
    return ipv6 ? PROFILE_RTP_IPV6 : PROFILE_RTP_IPV4;
  endfunction

  // the compressed flows of each carrier come back on the other port here
  function automatic int unsigned mixed_loop_carrier(pmap_frame frame);
    return frame.carrier == CARRIER_COMPRESS_DEFAULT ? CARRIER_DECOMPRESS_DEFAULT : CARRIER_DECOMPRESS;
  endfunction

  // a flow is its port, carrier, protocol, addresses and, for UDP, ports
  function automatic string mixed_flow(pmap_frame frame);
    string text;
    int first;
    int last;
    first = mixed_ipv6(frame) ? 8 : 12;
    last = mixed_ipv6(frame) ? 39 : 19;
    if (mixed_protocol(frame) == 8'd17) last += 4 + (mixed_ipv6(frame) ? 0 : ip_header_bytes(frame) - 20);
    text = $sformatf("p%0d/c%0d/%0d/", frame.port, frame.carrier, mixed_protocol(frame));
    for (int i = first; i <= last; i++) text = {text, $sformatf("%02h", frame.data[i])};
    return text;
  endfunction

  // a compressed frame of one port goes to the other, unless the loss pattern drops it
  function automatic void mixed_delivered(ctx_packet packet);
    pmap_frame frame;
    byte unsigned data[];
    int unsigned port;
    if (packet.frame != packet.original || packet.meta.mode != MODE_COMPRESS) return;
    if (ctx_withhold.exists(packet.index) | modes_lose(packet)) begin
      packet.withheld = 1'b1;
      return;
    end
    data = new[packet.out.size()];
    foreach (packet.out[i]) data[i] = packet.out[i];
    port = 1 - packet.frame.port;
    frame = new(port, mixed_loop_carrier(packet.original), port[0], 0, data,
                packet.original.case_name, packet.original.case_index);
    packet.peer = ctx_loop_ahead ? ctx_send_ahead(frame, packet.original) :
        ctx_send(frame, packet.original);
    ctx_fed.push_back(packet);
  endfunction

  // outcome of every frame sent on its own carrier: passed unchanged or compressed
  function automatic int mixed_check_sent(ctx_packet packets[$]);
    int misses;
    misses = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      bit passed;
      packet = packets[i];
      passed = mixed_passed(packet.original);
      if (!packet.delivered) begin
        $display("MISS %s flow %s: not delivered (dropped %0b)", packet.name(),
                 mixed_flow(packet.original), packet.dropped);
        misses++;
      end else if (passed && !(packet.meta.mode == MODE_PASS &&
                               packet.meta.reason == REASON_PASS_CONFIG &&
                               packet.same_as_original())) begin
        $display("MISS %s flow %s: left with mode %s reason %s, unchanged %0b, expected a pass",
                 packet.name(), mixed_flow(packet.original), packet.meta.mode.name(),
                 packet.meta.reason.name(), packet.same_as_original());
        misses++;
      end else if (!passed && !(packet.meta.mode == MODE_COMPRESS &&
                                packet.meta.reason == REASON_NONE && packet.packet_type() >= 0)) begin
        $display("MISS %s flow %s: left with mode %s reason %s, expected compressed",
                 packet.name(), mixed_flow(packet.original), packet.meta.mode.name(),
                 packet.meta.reason.name());
        misses++;
      end
    end
    check(misses == 0, $sformatf("%0d of %0d frames sent on their own carriers missed", misses,
                                 packets.size()));
    return misses;
  endfunction

  // Both ports must have compressed IR, IR-DYN and compressed packets of every profile and
  // rebuilt compressed formats of every CRC width, and every mode must have come from a carrier
  // and from a classifier entry.
  function automatic void mixed_check_coverage(ctx_packet packets[$]);
    bit seen[string];
    foreach (packets[i]) begin
      ctx_packet packet;
      ctx_packet peer;
      int unsigned port;
      packet = packets[i];
      port = packet.frame.port;
      if (!packet.delivered) continue;
      if (packet.meta.mode == MODE_PASS)
        seen[$sformatf("pass %0d %0d", port, packet.frame.carrier == CARRIER_COMPRESS)] = 1'b1;
      if (packet.meta.mode != MODE_COMPRESS || packet.packet_type() < 0) continue;
      seen[$sformatf("type %0d %0d %0d", port, mixed_frame_profile(packet.original),
                     packet.packet_type())] = 1'b1;
      seen[$sformatf("compress %0d %0d", port, packet.frame.carrier)] = 1'b1;
      peer = packet.peer;
      if (peer == null || !peer.delivered || peer.meta.mode != MODE_DECOMPRESS) continue;
      seen[$sformatf("decompress %0d %0d", peer.frame.port, peer.frame.carrier)] = 1'b1;
      if (packet.packet_type() == int'(PMAP_PACKET_COMPRESSED)) begin
        pmap_format_t format;
        format = mixed_format(int'(peer.meta.format));
        seen[$sformatf("crc %0d %0d", peer.frame.port, crc_bits_of(format.crc))] = 1'b1;
      end
    end

    for (int p = 0; p < PORTS; p++) begin
      int widths[4] = '{3, 7, 8, 32};
      foreach (KINDS_PROFILES[i])
        for (int t = 0; t < 3; t++)
          check(seen.exists($sformatf("type %0d %0d %0d", p, KINDS_PROFILES[i], t)),
                $sformatf("port %0d sent no packet of type %0d under %s", p, t,
                          kinds_profile_name(KINDS_PROFILES[i])));
      foreach (widths[w])
        check(seen.exists($sformatf("crc %0d %0d", p, widths[w])),
              $sformatf("port %0d rebuilt no compressed format with CRC-%0d", p, widths[w]));
      check(seen.exists($sformatf("pass %0d 0", p)) && seen.exists($sformatf("pass %0d 1", p)),
            $sformatf("port %0d did not pass by its carrier and by a classifier entry", p));
      check(seen.exists($sformatf("compress %0d %0d", p, CARRIER_COMPRESS_DEFAULT)) &&
            seen.exists($sformatf("compress %0d %0d", p, CARRIER_DECOMPRESS_DEFAULT)),
            $sformatf("port %0d did not compress by its carrier and on the decompressing carrier",
                      p));
      check(seen.exists($sformatf("decompress %0d %0d", p, CARRIER_DECOMPRESS)) &&
            seen.exists($sformatf("decompress %0d %0d", p, CARRIER_DECOMPRESS_DEFAULT)),
            $sformatf("port %0d did not decompress by a classifier entry and by its carrier", p));
    end
    $display("INFO mixed: %0d coverage points seen over both ports", seen.size());
  endfunction

  // outcomes by port, carrier, mode and reason, as the scoreboard settled them
  function automatic void mixed_outcomes();
    int tally[string];
    for (int p = 0; p < PORTS; p++)
      foreach (admitted[p][i]) begin
        pmap_flight flight;
        string key;
        string outcome;
        flight = admitted[p][i];
        if (flight.chosen == null) continue;
        outcome = flight.chosen.meta.mode.name();
        if (flight.chosen.drop) outcome = {"drop ", flight.chosen.note};
        key = $sformatf("port %0d carrier %0d %s %s", p, flight.frame.carrier, outcome,
                        flight.chosen.meta.reason.name());
        tally[key] = tally.exists(key) ? tally[key] + 1 : 1;
      end
    foreach (tally[key]) $display("INFO mixed outcome %s: %0d", key, tally[key]);
  endfunction

  task automatic mixed_start(int unsigned loss_window, ref pmap_frame frames[$]);
    load_case("mixed_modes", frames);
    program_mixed(loss_window);
    ctx_clear();
    ctx_tracking = 1'b1;
    ctx_mixed = 1'b1;
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60 + rng.below(30), 8);
  endtask

  task automatic test_mixed();
    pmap_frame frames[$];
    ctx_packet packets[$];
    mixed_start(0, frames);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(mixed_check_sent(packets));
    void'(ctx_check_loopback());
    mixed_outcomes();
    mixed_check_coverage(packets);
  endtask

  // the loss bursts of top_ctx_loss_bursts, per flow of the mix, on the compressed frames
  // between the ports
  task automatic test_mixed_loss();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_random loss;
    int position[string];
    int next_burst[string];
    int burst_left[string];
    bit after_burst[string];
    bit following[int];
    int bursts;
    int lost;
    int total;
    int rebuilt;
    int unsigned window;

    // a shorter window shows the rate the test would refuse
    if (!$value$plusargs("loss_window=%d", window)) window = MIXED_LOSS_WINDOW;
    mixed_start(window, frames);
    loss = new(longint'(seed) * 7919 + 29);
    bursts = 0;
    lost = 0;
    foreach (frames[i]) begin
      string flow;
      if (mixed_passed(frames[i])) continue;
      flow = mixed_flow(frames[i]);
      if (!position.exists(flow)) begin
        position[flow] = 0;
        next_burst[flow] = int'(LOSS_SETTLE) + int'(loss.below(30));
        burst_left[flow] = 0;
        after_burst[flow] = 1'b0;
      end
      if (burst_left[flow] == 0 && position[flow] == next_burst[flow]) begin
        burst_left[flow] = 1 + int'(loss.below(LOSS_BURST_MAX));
        bursts++;
      end
      if (burst_left[flow] > 0) begin
        ctx_withhold[i] = 1'b1;
        lost++;
        burst_left[flow]--;
        if (burst_left[flow] == 0) begin
          next_burst[flow] = position[flow] + 10 + int'(loss.below(40));
          after_burst[flow] = 1'b1;
        end
      end else if (after_burst[flow]) begin
        following[i] = 1'b1;
      end
      position[flow]++;
    end

    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(mixed_check_sent(packets));
    mixed_outcomes();

    total = 0;
    rebuilt = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      ctx_packet peer;
      string reason;
      if (!following.exists(i)) continue;
      total++;
      if (ctx_reconstructed(packets[i])) begin
        rebuilt++;
        continue;
      end
      packet = packets[i];
      peer = packet.peer;
      if (peer == null) reason = "never looped to the other port";
      else if (!peer.released) reason = "looped and never released";
      else if (peer.dropped) reason = "dropped on decompression";
      else if (!peer.delivered) reason = "decompressed egress incomplete";
      else if (peer.meta.mode != MODE_DECOMPRESS)
        reason = $sformatf("left with mode %s reason %s", peer.meta.mode.name(),
                           peer.meta.reason.name());
      else
        reason = $sformatf("rebuilt %0d bytes of %0d, first difference at byte %0d",
                           peer.out.size(), packet.original.data.size(), peer.first_difference());
      $display("MISS flow %s packet %s: %s", mixed_flow(packet.original), packet.name(), reason);
    end
    $display("INFO mixed loss: loss window %0d, %0d bursts of 1 to %0d packets (%0d lost) over %0d flows, %0d of %0d following packets rebuilt (%0.2f%%)",
             window, bursts, LOSS_BURST_MAX, lost, position.size(), rebuilt, total,
             total == 0 ? 0.0 : 100.0 * real'(rebuilt) / real'(total));
    check(total > 0 && 100 * rebuilt >= 99 * total,
          $sformatf("%0d of %0d packets after a loss burst rebuilt, fewer than 99%%", rebuilt, total));
  endtask
