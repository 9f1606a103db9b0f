  // carriers of the mode test, each parsing compressed headers and plain IP
  localparam int unsigned CARRIER_MODE_COMPRESS = 30;
  localparam int unsigned CARRIER_MODE_PASS = 31;
  localparam int unsigned CARRIER_MODE_DECOMPRESS = 32;

  // destination ports the mode classifier entries select on
  localparam logic [15:0] MODE_PORT_PASS = 16'hA000;
  localparam logic [15:0] MODE_PORT_COMPRESS = 16'hB000;
  localparam logic [15:0] MODE_PORT_UDP = 16'h9000;
  localparam logic [15:0] MODE_PORT_MASK = 16'hF000;

  localparam int unsigned REFRESH_TICKS = 3;
  localparam int unsigned KINDS_REFRESH_INTERVAL = 12;

  function automatic bit frame_ipv6(pmap_frame frame);
    return frame.data[0][7:4] == 4'd6;
  endfunction

  function automatic bit frame_extension(pmap_frame frame);
    return frame_ipv6(frame) && ipv6_extension_header(frame.data[6]);
  endfunction

  function automatic bit frame_options(pmap_frame frame);
    return !frame_ipv6(frame) && frame.data[0][3:0] > 4'd5;
  endfunction

  // addresses, and the flow label for IPv6
  function automatic string flow_name(pmap_frame frame, bit with_label = 1'b1);
    string text;
    int first;
    int last;
    text = frame_ipv6(frame) ? "6:" : "4:";
    first = frame_ipv6(frame) ? 8 : 12;
    last = frame_ipv6(frame) ? 39 : 19;
    for (int i = first; i <= last; i++) text = {text, $sformatf("%02h", frame.data[i])};
    if (frame_ipv6(frame) && with_label)
      text = {text, $sformatf("/%05h", {frame.data[1][3:0], frame.data[2], frame.data[3]})};
    return text;
  endfunction

  function automatic logic [15:0] frame_destination_port(pmap_frame frame);
    return frame_word(frame, (frame_ipv6(frame) ? 40 : ip_header_bytes(frame)) + 2);
  endfunction

  // the kinds programme, with the compressing carrier looped to the decompressing one on the
  // other port in both directions
  task automatic test_profiles();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_packet flows[$];
    int sent[string];
    int labels[string];
    int cids[string];
    int extension_count[PORTS];
    int options_count[PORTS];
    int decompressed[PORTS];
    logic [31:0] value;
    ctx_start("ctx_profiles", frames);
    program_kinds();
    ctx_far_end[int'(CARRIER_COMPRESS)] = int'(CARRIER_DECOMPRESS) | 256;
    foreach (frames[i])
      if (frame_extension(frames[i]) || frame_options(frames[i])) ctx_withhold[i] = 1'b1;
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 55 + rng.below(35), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);

    extension_count = '{0, 0};
    options_count = '{0, 0};
    foreach (packets[i]) begin
      ctx_packet packet;
      packet = packets[i];
      if (frame_extension(packet.original) || frame_options(packet.original)) begin
        reason_e expected;
        expected = frame_extension(packet.original) ? REASON_PASS_EXTENSION : REASON_PASS_PROFILE;
        if (frame_extension(packet.original)) extension_count[packet.frame.port]++;
        else options_count[packet.frame.port]++;
        check(packet.delivered && packet.meta.mode == MODE_PASS && packet.meta.reason == expected &&
              !packet.meta.ctx_valid && packet.same_as_original(),
              $sformatf("%s (next header or IHL byte %02h) left with mode %s reason %0d, unchanged %0b, expected reason %0d",
                        packet.name(), frame_ipv6(packet.original) ? packet.original.data[6] :
                        packet.original.data[0], packet.meta.mode.name(), packet.meta.reason,
                        packet.same_as_original(), expected));
        continue;
      end
      flows.push_back(packet);
    end
    void'(ctx_check_compressed(flows));
    void'(ctx_check_loopback());
    kinds_check_coverage(flows);

    // both directions, and a context of its own for every flow label
    decompressed = '{0, 0};
    foreach (flows[i]) begin
      ctx_packet packet;
      string name;
      packet = flows[i];
      if (packet.peer != null && packet.peer.delivered && packet.peer.meta.mode == MODE_DECOMPRESS)
        decompressed[packet.peer.frame.port]++;
      if (!packet.delivered || packet.packet_type() < 0) continue;
      name = flow_name(packet.original);
      if (!cids.exists(name)) begin
        cids[name] = packet.wire_cid();
        labels[flow_name(packet.original, 1'b0)] =
            labels.exists(flow_name(packet.original, 1'b0)) ? labels[flow_name(packet.original, 1'b0)] + 1 : 1;
      end
      check(packet.wire_cid() == cids[name],
            $sformatf("%s carries CID %0d, its flow started with %0d", packet.name(),
                      packet.wire_cid(), cids[name]));
      if (frame_ipv6(packet.original) && packet.packet_type() == int'(PMAP_PACKET_COMPRESSED))
        check(!kinds_format(int'(packet.meta.format)).ip_id,
              $sformatf("%s is IPv6 and was sent in format %0d, which carries the IP ID",
                        packet.name(), packet.meta.format));
      if (frame_ipv6(packet.original) && packet.packet_type() == int'(PMAP_PACKET_IR_DYN))
        check(packet.out[10] == 8'h00 && packet.out[11] == 8'h00,
              $sformatf("%s is an IPv6 IR-DYN with IP ID bytes %02h%02h", packet.name(),
                        packet.out[10], packet.out[11]));
    end
    foreach (labels[pair])
      if (labels[pair] > 1) begin
        int distinct[int];
        foreach (cids[name])
          if (name.substr(0, pair.len() - 1) == pair) distinct[cids[name]] = 1;
        check(distinct.size() == labels[pair],
              $sformatf("%0d flows that differ only in the flow label share %0d contexts",
                        labels[pair], distinct.size()));
        $display("INFO profiles: %0d flow labels of one address pair on %0d contexts", labels[pair],
                 distinct.size());
      end
    check(labels.size() < cids.size(), "no flows that differ only in the IPv6 flow label");
    $display("INFO profiles: decompressed %0d on port 0 and %0d on port 1, extension passes %0d/%0d, options passes %0d/%0d",
             decompressed[0], decompressed[1], extension_count[0], extension_count[1],
             options_count[0], options_count[1]);
    check(decompressed[0] > 100 && decompressed[1] > 100, "a direction carried too few packets");
    for (int p = 0; p < PORTS; p++) begin
      read_port_counter(p, CNT_PASS_EXTENSION, value);
      check(value == 32'(extension_count[p]),
            $sformatf("port %0d CNT_PASS_EXTENSION %0d, expected %0d", p, value, extension_count[p]));
    end
  endtask

  // modes per carrier and per flow

  task automatic program_modes();
    class_key_t key;
    class_key_t mask;
    write_parser_entry(PARSER_ENTRY_PLAIN, parser_rule(1'b1, PARSE_START_COMP, 16'h0000, 16'h8000,
                       LAYER_NONE, LEN_FIXED, 0, PARSE_START_STRICT, 0));
    write_carrier(CARRIER_MODE_COMPRESS, carrier_word(1'b1, MODE_COMPRESS, PROFILE_VOICE,
                                                      PARSE_START_COMP, DECOMPRESS_GROWTH));
    write_carrier(CARRIER_MODE_PASS, carrier_word(1'b1, MODE_PASS, PROFILE_VOICE,
                                                  PARSE_START_COMP, DECOMPRESS_GROWTH));
    write_carrier(CARRIER_MODE_DECOMPRESS, carrier_word(1'b1, MODE_DECOMPRESS, PROFILE_VOICE,
                                                        PARSE_START_COMP, DECOMPRESS_GROWTH));

    // the default programme's entries 0 to 5 make way, and no catch-all hides the defaults
    key = '0;
    mask = '0;
    mask.carrier = '1;
    mask.direction = 1'b1;
    key.direction = 1'b1;
    key.carrier = CARRIER_W'(CARRIER_MODE_COMPRESS);
    write_class_entry(0, key, mask, 1'b1, MODE_DECOMPRESS, PROFILE_VOICE);
    key.carrier = CARRIER_W'(CARRIER_MODE_PASS);
    write_class_entry(2, key, mask, 1'b1, MODE_DECOMPRESS, PROFILE_VOICE);
    key.direction = 1'b0;
    mask.direction = 1'b0;
    mask.dst_port = MODE_PORT_MASK;
    key.carrier = CARRIER_W'(CARRIER_MODE_COMPRESS);
    key.dst_port = MODE_PORT_PASS;
    write_class_entry(1, key, mask, 1'b1, MODE_PASS, PROFILE_VOICE);
    key.carrier = CARRIER_W'(CARRIER_MODE_PASS);
    key.dst_port = MODE_PORT_UDP;
    write_class_entry(3, key, mask, 1'b1, MODE_COMPRESS, PROFILE_VOICE);
    // An IR's embedded headers are classified like plain ones, so the far end's direction keeps
    // the IRs of this carrier away from its compress and pass entries.
    mask.direction = 1'b1;
    key.carrier = CARRIER_W'(CARRIER_MODE_DECOMPRESS);
    key.dst_port = MODE_PORT_PASS;
    write_class_entry(4, key, mask, 1'b1, MODE_PASS, PROFILE_VOICE);
    key.dst_port = MODE_PORT_COMPRESS;
    write_class_entry(5, key, mask, 1'b1, MODE_COMPRESS, PROFILE_VOICE);
    write_class_entry(CLASS_CATCH_ALL, '0, '0, 1'b0, MODE_COMPRESS, 7);
    commit_tables();
  endtask

  // Mode and reason the carrier default and the classifier give a plain frame. A carrier in
  // pass mode passes everything before the classifier is consulted.
  function automatic void mode_expected(pmap_frame frame, output mode_e mode, output reason_e reason);
    logic [15:0] range;
    range = frame_destination_port(frame) & MODE_PORT_MASK;
    mode = MODE_PASS;
    reason = REASON_PASS_CONFIG;
    case (frame.carrier)
      CARRIER_MODE_COMPRESS: if (range != MODE_PORT_PASS) mode = MODE_COMPRESS;
      CARRIER_MODE_PASS: ;
      default:
        if (range == MODE_PORT_COMPRESS) mode = MODE_COMPRESS;
        else if (range != MODE_PORT_PASS) reason = REASON_PASS_PROFILE;
    endcase
    if (mode == MODE_COMPRESS) reason = REASON_NONE;
  endfunction

  task automatic test_modes();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int tally[string];
    ctx_start("ctx_modes", frames);
    program_modes();
    ctx_far_end[int'(CARRIER_MODE_COMPRESS)] = int'(CARRIER_MODE_COMPRESS) | 256;
    ctx_far_end[int'(CARRIER_MODE_PASS)] = int'(CARRIER_MODE_PASS) | 256;
    ctx_far_end[int'(CARRIER_MODE_DECOMPRESS)] = int'(CARRIER_MODE_DECOMPRESS) | 256;
    foreach (frames[i]) begin
      mode_e mode;
      reason_e reason;
      mode_expected(frames[i], mode, reason);
      if (mode != MODE_COMPRESS) ctx_withhold[i] = 1'b1;
    end
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60 + rng.below(30), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);

    foreach (packets[i]) begin
      ctx_packet packet;
      mode_e mode;
      reason_e reason;
      string key;
      packet = packets[i];
      mode_expected(packet.original, mode, reason);
      check(packet.delivered && packet.meta.mode == mode && packet.meta.reason == reason &&
            (mode == MODE_COMPRESS ? packet.packet_type() >= 0 : packet.same_as_original()),
            $sformatf("%s on carrier %0d to port %04h left with mode %s reason %s, expected %s %s",
                      packet.name(), packet.frame.carrier, frame_destination_port(packet.original),
                      packet.meta.mode.name(), packet.meta.reason.name(), mode.name(), reason.name()));
      key = $sformatf("carrier %0d port %0d %s", packet.frame.carrier, packet.frame.port,
                      packet.meta.mode == MODE_COMPRESS ? "compress" : packet.meta.reason.name());
      tally[key] = tally.exists(key) ? tally[key] + 1 : 1;
      if (packet.peer != null && packet.peer.delivered && packet.peer.meta.mode == MODE_DECOMPRESS) begin
        key = $sformatf("carrier %0d port %0d decompress", packet.peer.frame.carrier,
                        packet.peer.frame.port);
        tally[key] = tally.exists(key) ? tally[key] + 1 : 1;
      end
    end
    void'(ctx_check_loopback());
    foreach (tally[key]) $display("INFO modes: %s %0d", key, tally[key]);

    // every carrier in every mode it takes, on both ports, and the pass carrier ignores its
    // compress and decompress entries
    check(!tally.exists("carrier 31 port 0 compress") && !tally.exists("carrier 31 port 1 compress"),
          "the pass carrier compressed");
    for (int p = 0; p < PORTS; p++) begin
      string wanted[$];
      wanted = '{"30 compress", "30 REASON_PASS_CONFIG", "30 decompress", "31 REASON_PASS_CONFIG",
                 "32 compress", "32 REASON_PASS_CONFIG", "32 decompress", "32 REASON_PASS_PROFILE"};
      foreach (wanted[i]) begin
        string key;
        key = $sformatf("carrier %s port %0d %s", wanted[i].substr(0, 1), p,
                        wanted[i].substr(3, wanted[i].len() - 1));
        check(tally.exists(key), $sformatf("no packet for %s", key));
      end
    end
  endtask

  // time-based refresh: rounds of one packet per flow, the time of day set before each round
  task automatic set_time(longint unsigned tick_count, int unsigned low);
    longint unsigned now;
    longint unsigned target;
    now = 64'h0123_4567_0000_0000 + 64'(cycle) + 64'(tod_shift);
    target = (tick_count << 16) | 64'(low);
    tod_shift = tod_shift + longint'(target - now);
  endtask

  task automatic test_refresh_time();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_profile_t profile;
    longint unsigned first_tick;
    int ticks[16] = '{0, 0, 0, 2, 3, 3, 5, 6, 11, 11, 13, 14, 14, 16, 17, 17};
    bit late[16] = '{0, 0, 0, 1, 0, 0, 1, 0, 0, 0, 1, 0, 0, 1, 0, 1};
    logic [15:0] last_refresh[logic [31:0]];
    int count[logic [31:0]];
    int one_short;
    int at_edge;
    int overdue;
    ctx_start("ctx_refresh_time", frames);
    profile = context_profile(PROFILE_REFRESH);
    profile.refresh_packets = '0;
    profile.refresh_time = 16'(REFRESH_TICKS);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_REFRESH * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(profile)));
    commit_tables();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 70, 4);

    // the first rounds sit just below the wrap of tod[31:16]
    first_tick = ((longint'(64'h0123_4567_0000_0000 + 64'(cycle)) >> 16) | 64'hFFFF) + 64'hFFFF;
    first_tick = first_tick - 64'd1;
    one_short = 0;
    at_edge = 0;
    overdue = 0;
    for (int round = 0; round < 16; round++) begin
      ctx_packet sent[$];
      longint unsigned round_tick;
      round_tick = first_tick + 64'(ticks[round]);
      set_time(round_tick, late[round] ? 32'hF000 : 32'h0000);
      for (int f = 0; f < 3; f++) begin
        ctx_packet packet;
        packet = ctx_send(frames[3*round+f], frames[3*round+f]);
        packet.index = 3 * round + f;
        packets.push_back(packet);
        sent.push_back(packet);
      end
      tx_enable = '{1'b1, 1'b1};
      drain(20000);
      foreach (sent[i]) begin
        ctx_packet packet;
        logic [31:0] flow;
        logic [15:0] now;
        int j;
        bit refresh;
        packet = sent[i];
        flow = rtp_ssrc(packet.original);
        now = round_tick[15:0];
        j = count.exists(flow) ? count[flow] : 0;
        count[flow] = j + 1;
        refresh = j < int'(REFRESH_WINDOW) || 16'(now - last_refresh[flow]) >= 16'(REFRESH_TICKS);
        if (j >= int'(REFRESH_WINDOW)) begin
          if (16'(now - last_refresh[flow]) == 16'(REFRESH_TICKS - 1) && late[round]) one_short++;
          if (16'(now - last_refresh[flow]) == 16'(REFRESH_TICKS) && !late[round]) at_edge++;
          if (16'(now - last_refresh[flow]) > 16'(REFRESH_TICKS)) overdue++;
        end
        check(packet.delivered && (packet.packet_type() == int'(PMAP_PACKET_IR)) == refresh,
              $sformatf("%s at tod[31:16] %04h, %0d ticks after its last refresh at %04h, has type %0d, refresh %0b expected",
                        packet.name(), now, 16'(now - last_refresh[flow]), last_refresh[flow],
                        packet.packet_type(), refresh));
        if (refresh) last_refresh[flow] = now;
      end
    end
    $display("INFO refresh time: T %0d ticks, %0d packets one tick before, %0d at the tick, %0d later",
             REFRESH_TICKS, one_short, at_edge, overdue);
    check(one_short > 0 && at_edge > 0 && overdue > 0, "the rounds missed an edge of the interval");
    void'(ctx_check_compressed(packets));
    ctx_feed_in_order();
    void'(ctx_check_loopback());
  endtask

  // count-based refresh for every profile of the kinds programme
  task automatic refresh_count_kinds();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int count[string];
    int refreshes[int];
    ctx_clear();
    load_case("ctx_kinds", frames);
    program_kinds();
    foreach (KINDS_PROFILES[i]) begin
      pmap_profile_t profile;
      profile = kinds_profile(KINDS_PROFILES[i]);
      profile.refresh_packets = 16'(KINDS_REFRESH_INTERVAL);
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(KINDS_PROFILES[i] * PROFILE_STRIDE),
                  PROFILE_WORDS, 256'(pmap_profile_word(profile)));
    end
    commit_tables();
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    void'(ctx_check_compressed(packets));
    foreach (packets[i]) begin
      ctx_packet packet;
      string flow;
      int unsigned profile;
      int window;
      int j;
      bit refresh;
      packet = packets[i];
      flow = {flow_name(packet.original), $sformatf(" %0d", packet.original.carrier)};
      profile = kinds_frame_profile(packet.original);
      window = int'(kinds_profile(profile).loss_window);
      j = count.exists(flow) ? count[flow] : 0;
      count[flow] = j + 1;
      refresh = j < window || j % int'(KINDS_REFRESH_INTERVAL) == 0;
      if (!packet.delivered) continue;
      if (refresh && j >= window)
        refreshes[profile] = refreshes.exists(profile) ? refreshes[profile] + 1 : 1;
      check((packet.packet_type() == int'(PMAP_PACKET_IR)) == refresh,
            $sformatf("%s of %s is packet %0d overdue learning with N %0d and L %0d and has type %0d",
                      packet.name(), kinds_profile_name(profile), j, KINDS_REFRESH_INTERVAL, window,
                      packet.packet_type()));
    end
    foreach (KINDS_PROFILES[i]) begin
      int n;
      n = refreshes.exists(KINDS_PROFILES[i]) ? refreshes[KINDS_PROFILES[i]] : 0;
      $display("INFO refresh: %s %0d refresh IRs", kinds_profile_name(KINDS_PROFILES[i]), n);
      check(n > 0, $sformatf("%s sent no refresh IR", kinds_profile_name(KINDS_PROFILES[i])));
    end
    ctx_feed_in_order();
    void'(ctx_check_loopback());
  endtask
