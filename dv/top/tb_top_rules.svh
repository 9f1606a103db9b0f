  // packet type and format per frame from a case's expectation file
  task automatic read_expected_kinds(string name, ref string kinds[$], ref int formats[$]);
    int descriptor;
    string line;
    descriptor = $fopen({case_folder, "/", name}, "r");
    if (descriptor == 0) begin
      fail($sformatf("cannot read %s", name));
      return;
    end
    while ($fgets(line, descriptor) != 0) begin
      int index;
      int format;
      string kind;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s %d", index, kind, format) != 3 || index != kinds.size()) begin
        fail($sformatf("bad line in %s: %s", name, line));
        break;
      end
      kinds.push_back(kind);
      formats.push_back(format);
    end
    $fclose(descriptor);
  endtask

  function automatic int expected_type(string kind);
    if (kind == "ir") return int'(PMAP_PACKET_IR);
    if (kind == "ir_dyn") return int'(PMAP_PACKET_IR_DYN);
    return int'(PMAP_PACKET_COMPRESSED);
  endfunction

  task automatic write_profile(int unsigned index, pmap_profile_t profile);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(index * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(profile)));
  endtask

  function automatic string signed_text(int value);
    if (value < 0) return $sformatf("-%0d", -value);
    return $sformatf("+%0d", value);
  endfunction

  // jump carriers 36 to 39 on profiles 4 to 7 over the LSB window formats; the masks offer k_ts 0
  // alone, then 4 and 8 as well, then 16, then 32
  localparam int unsigned CARRIER_JUMP_FIRST = 36;
  localparam int unsigned PROFILE_JUMP_FIRST = 4;
  localparam int unsigned JUMP_CARRIERS = 4;

  function automatic pmap_profile_t jump_profile(int unsigned number);
    logic [15:0] mask[JUMP_CARRIERS] = '{16'h0FFC, 16'h3FFC, 16'h7FFC, 16'hFFFC};
    pmap_profile_t profile;
    profile = context_profile(PROFILE_VOICE);
    profile.ir_format = 4'd0;
    profile.ir_dyn_format = 4'd1;
    profile.stride = 16'd1;
    profile.loss_window = number == 2 ? 5'd1 : 5'd3;
    profile.min_sn_width = 5'd2;
    profile.min_ts_width = 5'd4;
    profile.format_mask = mask[number];
    return profile;
  endfunction

  task automatic program_jumps();
    program_lsb();
    for (int n = 0; n < JUMP_CARRIERS; n++) begin
      write_profile(PROFILE_JUMP_FIRST + n, jump_profile(n));
      write_carrier(CARRIER_JUMP_FIRST + n, carrier_word(1'b1, MODE_COMPRESS,
                                                         PROFILE_JUMP_FIRST + n,
                                                         PARSE_START_STRICT, COMPRESS_GROWTH));
    end
    commit_tables();
  endtask

  // TS_scaled jumps by 2^16 - 1, 2^16, 2^16 + 1, multiples of 2^16 and large amounts; every packet
  // takes the type and format of the width rule and is rebuilt byte for byte at the far end
  task automatic test_ts_jumps();
    pmap_frame frames[$];
    ctx_packet packets[$];
    string kinds[$];
    int formats[$];
    int whole[JUMP_CARRIERS];
    int dynamic[JUMP_CARRIERS];
    ctx_start("ctx_ts_jumps", frames);
    program_jumps();
    read_expected_kinds("ctx_ts_jumps_expect.txt", kinds, formats);
    check(kinds.size() == frames.size(),
          $sformatf("%0d expectations for %0d frames", kinds.size(), frames.size()));

    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 80, 4);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));

    whole = '{default: 0};
    dynamic = '{default: 0};
    foreach (packets[i]) begin
      ctx_packet packet;
      int number;
      int type_expected;
      packet = packets[i];
      if (i >= kinds.size() || !packet.delivered) continue;
      number = int'(packet.frame.carrier) - int'(CARRIER_JUMP_FIRST);
      type_expected = expected_type(kinds[i]);
      check(packet.packet_type() == type_expected &&
            (type_expected != int'(PMAP_PACKET_COMPRESSED) || int'(packet.meta.format) == formats[i]),
            $sformatf("%s sent type %0d format %0d, the width rule gives %s format %0d",
                      packet.name(), packet.packet_type(), packet.meta.format, kinds[i],
                      formats[i]));
      if (number < 0 || number >= int'(JUMP_CARRIERS)) continue;
      if (type_expected == int'(PMAP_PACKET_IR_DYN)) dynamic[number]++;
      if (type_expected == int'(PMAP_PACKET_COMPRESSED) && lsb_format(formats[i]).k_ts == 32)
        whole[number]++;
    end
    for (int n = 0; n < JUMP_CARRIERS; n++)
      $display("INFO ts jumps: carrier %0d mask %04h, %0d IR-DYN and %0d with TS_scaled whole",
               CARRIER_JUMP_FIRST + n, jump_profile(n).format_mask, dynamic[n], whole[n]);
    void'(ctx_check_loopback());
  endtask

  // N per phase of the refresh commit case; the first phase leaves the three flows at counts 3, 6
  // and 9, so the commit of N = 6 lands above, at and below them
  localparam int unsigned REFRESH_PHASES = 5;
  localparam int unsigned REFRESH_PHASE_N[REFRESH_PHASES] = '{16, 6, 40, 0, 5};
  localparam int unsigned REFRESH_PHASE_FRAMES[REFRESH_PHASES] = '{18, 36, 135, 15, 24};

  task automatic test_refresh_commit();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int phase_of[$];
    int count[logic [31:0]];
    int sent[logic [31:0]];
    int refreshes[REFRESH_PHASES];
    int first;
    ctx_start("ctx_refresh_commit", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 90, 4);
    ctx_stream = 1'b1;

    // each phase under its own N, committed with no packet in flight
    first = 0;
    for (int phase = 0; phase < REFRESH_PHASES; phase++) begin
      pmap_profile_t profile;
      profile = context_profile(PROFILE_REFRESH);
      profile.refresh_packets = 16'(REFRESH_PHASE_N[phase]);
      write_profile(PROFILE_REFRESH, profile);
      commit_tables();
      for (int i = first; i < first + int'(REFRESH_PHASE_FRAMES[phase]) && i < frames.size(); i++)
      begin
        packets.push_back(ctx_send(frames[i], frames[i]));
        packets[i].index = i;
        phase_of.push_back(phase);
      end
      first += int'(REFRESH_PHASE_FRAMES[phase]);
      tx_enable = '{1'b1, 1'b1};
      drain(400000);
    end
    check(first == frames.size(), $sformatf("phases of %0d frames, case of %0d", first,
                                            frames.size()));
    void'(ctx_check_compressed(packets));

    // the count rule, per flow in arrival order
    refreshes = '{default: 0};
    foreach (packets[i]) begin
      ctx_packet packet;
      logic [31:0] flow;
      int n;
      int j;
      int c;
      bit due;
      packet = packets[i];
      flow = rtp_ssrc(packet.original);
      n = int'(REFRESH_PHASE_N[phase_of[i]]);
      j = sent.exists(flow) ? sent[flow] : 0;
      c = count.exists(flow) ? count[flow] : 0;
      due = n != 0 && (c == 0 || c >= n);
      if (packet.delivered) begin
        if (due && j >= int'(REFRESH_WINDOW)) refreshes[phase_of[i]]++;
        check((packet.packet_type() == int'(PMAP_PACKET_IR)) == (due || j < int'(REFRESH_WINDOW)),
              $sformatf("%s is packet %0d of its flow with count %0d and N %0d in phase %0d, and has type %0d",
                        packet.name(), j, c, n, phase_of[i], packet.packet_type()));
      end
      sent[flow] = j + 1;
      count[flow] = n == 0 || c + 1 >= n ? 0 : c + 1;
    end
    for (int phase = 0; phase < REFRESH_PHASES; phase++)
      $display("INFO refresh commit: phase %0d with N %0d, %0d refresh IRs", phase,
               REFRESH_PHASE_N[phase], refreshes[phase]);
    void'(ctx_check_loopback());
  endtask

  // decompression length limits: compressing carriers 40 (short frames, length inferred) and 41
  // (long frames, length carried) loop into decompressing carriers 42 and 43, whose profiles 6
  // and 7 hold the limits
  localparam int unsigned CARRIER_LENGTH_SHORT = 40;
  localparam int unsigned CARRIER_LENGTH_LONG = 41;
  localparam int unsigned CARRIER_LENGTH_FAR_SHORT = 42;
  localparam int unsigned CARRIER_LENGTH_FAR_LONG = 43;
  localparam int unsigned PROFILE_LENGTH_SHORT = 6;
  localparam int unsigned PROFILE_LENGTH_LONG = 7;
  localparam int unsigned LENGTH_LIMIT_SHORT = 150;
  localparam int unsigned LENGTH_LIMIT_LONG = 300;
  localparam int unsigned LENGTH_REGION = 40;
  localparam int unsigned LENGTH_FLOWS = 4;
  localparam int unsigned LENGTH_PHASES = 7;
  localparam int unsigned LENGTH_PHASE_ROUNDS[LENGTH_PHASES] = '{10, 8, 3, 3, 8, 1, 1};
  localparam int unsigned LENGTH_PHASE_HEADER[LENGTH_PHASES] = '{41, 40, 39, 38, 40, 40, 40};
  localparam int unsigned LENGTH_PROBE_PHASE = 5;
  localparam int unsigned LENGTH_SWEEP_WAIT = 20000;

  // Built with if and else, because Verilator pads the shorter string of a conditional.
  function automatic string length_flow_name(bit checksum, bit inferred);
    string name;
    if (checksum) name = "checksum";
    else name = "no checksum";
    if (inferred) name = {name, " inferred"};
    else name = {name, " carried"};
    return name;
  endfunction

  function automatic pmap_profile_t length_profile(int unsigned max_packet,
                                                   int unsigned max_header);
    pmap_profile_t profile;
    profile = context_profile(PROFILE_VOICE);
    profile.max_header = 8'(max_header);
    profile.max_packet = 16'(max_packet);
    return profile;
  endfunction

  task automatic program_length_limits(int unsigned max_header);
    write_profile(PROFILE_LENGTH_SHORT, length_profile(LENGTH_LIMIT_SHORT, max_header));
    write_profile(PROFILE_LENGTH_LONG, length_profile(LENGTH_LIMIT_LONG, max_header));
  endtask

  task automatic program_lengths();
    program_length_limits(LENGTH_PHASE_HEADER[0]);
    write_carrier(CARRIER_LENGTH_SHORT, carrier_word(1'b1, MODE_COMPRESS, PROFILE_REPAIR,
                                                     PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_LENGTH_LONG, carrier_word(1'b1, MODE_COMPRESS, PROFILE_REPAIR,
                                                    PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_LENGTH_FAR_SHORT, carrier_word(1'b1, MODE_DECOMPRESS,
                                                         PROFILE_LENGTH_SHORT, PARSE_START_COMP,
                                                         DECOMPRESS_GROWTH));
    write_carrier(CARRIER_LENGTH_FAR_LONG, carrier_word(1'b1, MODE_DECOMPRESS,
                                                        PROFILE_LENGTH_LONG, PARSE_START_COMP,
                                                        DECOMPRESS_GROWTH));
    // the carriers' own modes and profiles apply with no catch-all entry
    write_class_entry(CLASS_CATCH_ALL, '0, '0, 1'b0, MODE_COMPRESS, 7);
    commit_tables();
    ctx_far_end[int'(CARRIER_LENGTH_SHORT)] = int'(CARRIER_LENGTH_FAR_SHORT) | 256;
    ctx_far_end[int'(CARRIER_LENGTH_LONG)] = int'(CARRIER_LENGTH_FAR_LONG) | 256;
  endtask

  // key and state words of one context
  task automatic context_words(int unsigned id, output logic [31:0] words[$]);
    pmap_model_fields_pkg::key_word_t key;
    logic [31:0] word;
    words.delete();
    context_readout(id, key);
    for (int w = 0; w < int'(CTX_KEY_WORDS); w++) words.push_back(key[32*w+:32]);
    for (int w = 0; w < int'(STATE_WORDS); w++) begin
      axil_read(REG_CTX_STATE_BASE + AXIL_ADDR_W'(4 * w), word);
      words.push_back(word);
    end
  endtask

  // The far end's limit check at limit - 1, limit, limit + 1 and limit + 2, for the header
  // length through commits of the limit and for the packet length through the frame sizes. A
  // dropped packet writes nothing: the next one decodes as if it never came, and a readout taken
  // a sweep later is unchanged.
  task automatic test_decomp_length();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int phase_of[$];
    int ids[LENGTH_FLOWS];
    logic [31:0] readout_before[LENGTH_FLOWS][$];
    int cases[string];
    int dropped;
    int rebuilt;
    int first;
    logic [31:0] value;
    ctx_start("ctx_decomp_length", frames);
    program_lengths();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 90, 4);
    ctx_stream = 1'b1;

    first = 0;
    for (int phase = 0; phase < LENGTH_PHASES; phase++) begin
      int count;
      if (phase > 0 && LENGTH_PHASE_HEADER[phase] != LENGTH_PHASE_HEADER[phase-1]) begin
        program_length_limits(LENGTH_PHASE_HEADER[phase]);
        commit_tables();
      end

      // readout of every far-end context, a sweep ahead of the probe
      if (phase == LENGTH_PROBE_PHASE) begin
        for (int n = 0; n < LENGTH_FLOWS; n++) begin
          ids[n] = -1;
          for (int i = first - 1; i >= 0 && ids[n] < 0; i--)
            if (i % LENGTH_FLOWS == n && packets[i].peer != null && packets[i].peer.delivered &&
                packets[i].peer.meta.mode == MODE_DECOMPRESS)
              ids[n] = int'(packets[i].peer.meta.ctx_id);
          check(ids[n] >= 0, $sformatf("flow %0d has no decompressed packet before the probe", n));
          if (ids[n] >= 0) begin
            logic [31:0] words[$];
            context_words(ids[n], words);
            readout_before[n] = words;
          end
        end
        wait_cycles(LENGTH_SWEEP_WAIT);
      end

      count = int'(LENGTH_PHASE_ROUNDS[phase] * LENGTH_FLOWS);
      for (int i = first; i < first + count && i < frames.size(); i++) begin
        packets.push_back(ctx_send(frames[i], frames[i]));
        packets[i].index = i;
        phase_of.push_back(phase);
      end
      first += count;
      tx_enable = '{1'b1, 1'b1};
      drain(400000);

      // the dropped probe left the contexts as they were
      if (phase == LENGTH_PROBE_PHASE)
        for (int n = 0; n < LENGTH_FLOWS; n++) begin
          logic [31:0] readout_after[$];
          if (ids[n] < 0) continue;
          context_words(ids[n], readout_after);
          foreach (readout_after[w])
            check(readout_after[w] == readout_before[n][w],
                  $sformatf("context %0d word %0d is %08h after a dropped packet, %08h before",
                            ids[n], w, readout_after[w], readout_before[n][w]));
        end
    end
    check(first == frames.size(), $sformatf("phases of %0d frames, case of %0d", first,
                                            frames.size()));
    void'(ctx_check_compressed(packets));

    // each fed packet against the limits of its phase
    dropped = 0;
    rebuilt = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      int limit;
      int length;
      int header_limit;
      bit drop;
      string name;
      packet = packets[i];
      if (!packet.delivered || packet.peer == null) continue;
      limit = packet.frame.carrier == CARRIER_LENGTH_SHORT ? LENGTH_LIMIT_SHORT :
          LENGTH_LIMIT_LONG;
      header_limit = int'(LENGTH_PHASE_HEADER[phase_of[i]]);
      length = int'(frame_word(packet.original, 2));
      drop = int'(LENGTH_REGION) > header_limit || length > limit;
      name = {length_flow_name(frame_word(packet.original, 26) != 0,
                               packet.frame.carrier == CARRIER_LENGTH_SHORT),
              " packet ", signed_text(length - limit), " header ",
              signed_text(int'(LENGTH_REGION) - header_limit)};
      cases[name] = cases.exists(name) ? cases[name] + 1 : 1;
      if (drop) begin
        dropped++;
        check(packet.peer.released && packet.peer.dropped,
              $sformatf("%s (IP packet %0d, limit %0d, header limit %0d) was not dropped at the far end",
                        packet.name(), length, limit, header_limit));
      end else begin
        rebuilt++;
        if (!ctx_reconstructed(packet)) begin
          ctx_report_peer(packet);
          fail($sformatf("%s (IP packet %0d, limit %0d, header limit %0d) was not rebuilt",
                         packet.name(), length, limit, header_limit));
        end
      end
    end
    foreach (cases[name]) $display("INFO decompression length: %s: %0d", name, cases[name]);
    $display("INFO decompression length: %0d dropped, %0d rebuilt", dropped, rebuilt);

    // every offset from the limit, both ways of giving the length, with and without checksum
    for (int offset = -1; offset <= 2; offset++)
      for (int flow = 0; flow < 4; flow++) begin
        string kind;
        string header;
        string packet;
        kind = length_flow_name(flow[0], flow[1]);
        header = {" header ", signed_text(offset)};
        packet = {" packet ", signed_text(offset)};
        check(cases.exists({kind, " packet -1", header}) || cases.exists({kind, " packet +0", header}),
              {"no packet within the packet limit for ", kind, header});
        check(cases.exists({kind, packet, " header +0"}), {"no case for ", kind, packet, " header +0"});
      end

    // counted once under the length reason on the far port, and nothing else dropped there
    read_port_counter(1, CNT_DROP_LENGTH, value);
    check(value == 32'(dropped), $sformatf("port 1 CNT_DROP_LENGTH %0d, expected %0d", value,
                                           dropped));
    foreach (packets[i])
      if (packets[i].peer != null && packets[i].peer.dropped)
        check(packets[i].peer.released, $sformatf("%s dropped before its release",
                                                   packets[i].name()));
    read_port_counter(1, CNT_DROP_CRC, value);
    check(value == 0, $sformatf("port 1 CNT_DROP_CRC %0d", value));
    read_port_counter(1, CNT_DROP_NO_CTX, value);
    check(value == 0, $sformatf("port 1 CNT_DROP_NO_CTX %0d", value));
  endtask

  // The length carriers' flows change their UDP checksum flag at packets 12 and 24, and their
  // twins on carrier 44 hold it the other way. A twin's IR-DYN under its flow's CID therefore
  // passes its CRC at the far end and differs from the key word only in that flag.
  localparam int unsigned CARRIER_FLAG_TWIN = 44;
  localparam int unsigned FLAG_FLOWS = 4;
  localparam int unsigned FLAG_PHASES = 3;
  localparam int unsigned FLAG_PHASE_PACKETS = 12;
  localparam int unsigned FLAG_TOS_CHANGE = 6;
  localparam int unsigned FLAG_KEY_CHECKSUM = 24;
  localparam int unsigned FLAG_KEY_EXPIRY_WORD = 13;

  function automatic bit flag_of(pmap_frame frame);
    return frame_word(frame, 26) != 16'h0;
  endfunction

  task automatic test_decomp_flag();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_packet probes[$];
    int phase_of[$];
    int per_phase;
    int dropped;
    int rebuilt;
    logic [31:0] value;
    ctx_start("ctx_decomp_flag", frames);
    program_lengths();
    write_carrier(CARRIER_FLAG_TWIN, carrier_word(1'b1, MODE_COMPRESS, PROFILE_REPAIR,
                                                  PARSE_START_STRICT, COMPRESS_GROWTH));
    commit_tables();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 90, 4);
    ctx_stream = 1'b1;
    per_phase = int'(2 * FLAG_FLOWS * FLAG_PHASE_PACKETS);
    check(frames.size() == int'(FLAG_PHASES) * per_phase,
          $sformatf("case of %0d frames, expected %0d", frames.size(),
                    int'(FLAG_PHASES) * per_phase));

    for (int phase = 0; phase < FLAG_PHASES; phase++) begin
      int first;
      first = phase * per_phase;
      for (int i = first; i < first + per_phase && i < frames.size(); i++) begin
        packets.push_back(ctx_send(frames[i], frames[i]));
        packets[i].index = i;
        phase_of.push_back(phase);
      end
      tx_enable = '{1'b1, 1'b1};
      drain(400000);
      if (phase == FLAG_PHASES - 1 || packets.size() < first + per_phase) continue;

      // each twin's IR-DYN under its flow's CID, with a readout around it
      for (int n = 0; n < FLAG_FLOWS; n++) begin
        ctx_packet flow;
        ctx_packet twin;
        ctx_packet probe;
        ctx_packet last;
        pmap_frame frame;
        logic [31:0] readout_before[$];
        logic [31:0] readout_after[$];
        byte unsigned data[$];
        byte unsigned bytes[];
        int far;
        int id;
        int flow_index;
        flow_index = first + n * int'(FLAG_PHASE_PACKETS) + int'(FLAG_TOS_CHANGE);
        flow = packets[flow_index];
        twin = packets[flow_index+per_phase/2];
        last = null;
        for (int index = flow_index - int'(FLAG_TOS_CHANGE) + int'(FLAG_PHASE_PACKETS) - 1;
             index >= flow_index - int'(FLAG_TOS_CHANGE) && last == null; index--) begin
          ctx_packet packet;
          packet = packets[index];
          if (packet.peer != null && packet.peer.delivered &&
              packet.peer.meta.mode == MODE_DECOMPRESS)
            last = packet;
        end
        if (!flow.delivered || !twin.delivered || twin.packet_type() != int'(PMAP_PACKET_IR_DYN) ||
            last == null) begin
          fail($sformatf("no IR-DYN to take from %s for %s", twin.name(), flow.name()));
          continue;
        end
        check(flag_of(flow.original) != flag_of(twin.original),
              $sformatf("%s and its twin %s have one UDP checksum flag", flow.name(), twin.name()));
        id = int'(last.peer.meta.ctx_id);
        context_words(id, readout_before);
        check(readout_before[0][FLAG_KEY_CHECKSUM] == flag_of(flow.original),
              $sformatf("context %0d of %s holds UDP checksum flag %0b in its key word", id,
                        flow.name(), readout_before[0][FLAG_KEY_CHECKSUM]));

        data = twin.out;
        set_cid(data, flow.wire_cid());
        bytes = new[data.size()];
        foreach (data[i]) bytes[i] = data[i];
        far = flow.frame.carrier == CARRIER_LENGTH_SHORT ? int'(CARRIER_LENGTH_FAR_SHORT) :
            int'(CARRIER_LENGTH_FAR_LONG);
        frame = new(1, far, 1'b1, 0, bytes, twin.original.case_name, twin.original.case_index);
        probe = ctx_send(frame, twin.original);
        probes.push_back(probe);
        tx_enable = '{1'b1, 1'b1};
        drain(20000);
        check(probe.released && probe.dropped,
              $sformatf("IR-DYN of %s with flag %0b on context %0d (key flag %0b): released %0b dropped %0b",
                        twin.name(), flag_of(twin.original), id, flag_of(flow.original),
                        probe.released, probe.dropped));

        // only the touch may move
        context_words(id, readout_after);
        foreach (readout_after[w])
          if (w != FLAG_KEY_EXPIRY_WORD)
            check(readout_after[w] == readout_before[w],
                  $sformatf("context %0d word %0d is %08h after the IR-DYN of %s, %08h before", id,
                            w, readout_after[w], twin.name(), readout_before[w]));
      end
    end
    void'(ctx_check_compressed(packets));

    // IRs after every flag change, on the flows and their twins
    foreach (packets[i]) begin
      int position;
      position = (i % per_phase) % int'(FLAG_PHASE_PACKETS);
      if (phase_of[i] == 0 || position >= int'(REPAIR_WINDOW) || !packets[i].delivered) continue;
      check(packets[i].packet_type() == int'(PMAP_PACKET_IR),
            $sformatf("%s is packet %0d after a UDP checksum flag change and has type %0d",
                      packets[i].name(), position, packets[i].packet_type()));
    end

    // every fed packet against the limits
    dropped = 0;
    rebuilt = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      int limit;
      int length;
      packet = packets[i];
      if (!packet.delivered || packet.peer == null) continue;
      limit = packet.frame.carrier == CARRIER_LENGTH_SHORT ? LENGTH_LIMIT_SHORT :
          LENGTH_LIMIT_LONG;
      length = int'(frame_word(packet.original, 2));
      if (length > limit) begin
        dropped++;
        check(packet.peer.released && packet.peer.dropped,
              $sformatf("%s (IP packet %0d, limit %0d, checksum flag %0b) was not dropped at the far end",
                        packet.name(), length, limit, flag_of(packet.original)));
      end else begin
        rebuilt++;
        if (!ctx_reconstructed(packet)) begin
          ctx_report_peer(packet);
          fail($sformatf("%s (IP packet %0d, limit %0d, checksum flag %0b) was not rebuilt",
                         packet.name(), length, limit, flag_of(packet.original)));
        end
      end
    end
    $display("INFO checksum flag: %0d dropped for length, %0d rebuilt, %0d IR-DYN probes",
             dropped, rebuilt, probes.size());
    check(dropped > 0 && rebuilt > 0, "the flows did not reach both sides of the limit");

    read_port_counter(1, CNT_DROP_LENGTH, value);
    check(value == 32'(dropped), $sformatf("port 1 CNT_DROP_LENGTH %0d, expected %0d", value,
                                           dropped));
    read_port_counter(1, CNT_DROP_CTX_STATE, value);
    check(value == 32'(probes.size()),
          $sformatf("port 1 CNT_DROP_CTX_STATE %0d, expected %0d", value, probes.size()));
    read_port_counter(1, CNT_DROP_CRC, value);
    check(value == 0, $sformatf("port 1 CNT_DROP_CRC %0d", value));
    read_port_counter(1, CNT_DROP_NO_CTX, value);
    check(value == 0, $sformatf("port 1 CNT_DROP_NO_CTX %0d", value));
  endtask
