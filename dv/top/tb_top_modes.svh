  `include "tb_top_modes_channel.svh"

  // the decompressing carriers of the context and mixed programmes both take this profile, so
  // its word 2 sets the mode of every looped flow
  localparam int unsigned MODES_PROFILE = PROFILE_VOICE;
  localparam int unsigned MODES_PROFILE_WORD = 2;
  localparam int unsigned MODES_ACK_INTERVAL = 4;
  localparam int unsigned MODES_O_WINDOW = LOSS_BURST_MAX + 1;
  localparam int unsigned MODES_R_WINDOW = 4;
  localparam int unsigned MODES_R_BURST_MAX = 200;
  localparam int unsigned MODES_LONG_DELAY = 3000;
  localparam int unsigned MODES_RECOVERY = 24;
  localparam int unsigned MODES_R_LIMIT = 16384;

  // packet types at the start of a compressed header
  localparam int MODES_TYPE_IR = int'(PMAP_PACKET_IR);
  localparam int MODES_TYPE_IR_DYN = int'(PMAP_PACKET_IR_DYN);
  localparam int MODES_TYPE_COMPRESSED = int'(PMAP_PACKET_COMPRESSED);

  function automatic string mode_name(fb_mode_e mode);
    case (mode)
      FB_MODE_U: return "U";
      FB_MODE_O: return "O";
      FB_MODE_R: return "R";
      default: return "reserved";
    endcase
  endfunction

  task automatic modes_decompressor(fb_mode_e mode, int unsigned interval);
    logic [255:0] raw;
    logic [31:0] word;
    raw = 256'(pmap_profile_word(context_profile(MODES_PROFILE)));
    word = raw[32*MODES_PROFILE_WORD+:32];
    word[1:0] = mode;
    word[15:8] = 8'(interval);
    axil_write(REG_PROFILE_BASE + AXIL_ADDR_W'(MODES_PROFILE * PROFILE_STRIDE +
                                               4 * MODES_PROFILE_WORD), word);
  endtask

  // losses decided as a compressed frame leaves, beside the planned ones in ctx_withhold
  bit    modes_repair_loss = 1'b0;
  int    modes_repair_count;
  int    modes_repair_armed[string];
  int    modes_repairs_lost;
  string modes_ir_flow = "";
  int    modes_ir_until;
  int    modes_ir_position;
  int    modes_irs_lost;

  function automatic bit modes_lose(ctx_packet packet);
    string flow;
    bit planned;
    int kind;
    planned = ctx_withhold.exists(packet.index);
    flow = mixed_flow(packet.original);
    kind = packet.packet_type();

    // every IR of one flow among its first packets
    if (flow == modes_ir_flow) begin
      modes_ir_position++;
      if (modes_ir_position <= modes_ir_until && kind == MODES_TYPE_IR) begin
        modes_irs_lost++;
        return 1'b1;
      end
    end

    // the IR-DYNs that repair a flow after each of its planned bursts
    if (modes_repair_loss) begin
      if (planned) begin
        modes_repair_armed[flow] = int'(modes_repair_count);
        return 1'b1;
      end
      if (modes_repair_armed.exists(flow) && modes_repair_armed[flow] > 0 &&
          kind == MODES_TYPE_IR_DYN) begin
        modes_repair_armed[flow]--;
        modes_repairs_lost++;
        return 1'b1;
      end
    end
    return planned;
  endfunction

  function automatic void modes_clear();
    modes_repair_loss = 1'b0;
    modes_repair_armed.delete();
    modes_repairs_lost = 0;
    modes_ir_flow = "";
    modes_ir_until = 0;
    modes_ir_position = 0;
    modes_irs_lost = 0;
    modes_channel_clear();
  endfunction

  // the mixed programme with the decompressor's mode, and the channel looped
  task automatic modes_start(fb_mode_e mode, int unsigned window, ref pmap_frame frames[$]);
    load_case("modes_flows", frames);
    program_mixed(window);
    modes_decompressor(mode, MODES_ACK_INTERVAL);
    commit_tables();
    ctx_clear();
    modes_clear();
    ctx_tracking = 1'b1;
    ctx_mixed = 1'b1;
    ctx_loop_ahead = 1'b1;
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 6);
  endtask

  // Per flow, bursts of burst_min to burst_max lost packets, the first after LOSS_SETTLE packets
  // and the next 10 to 49 packets after the end of the one before. Packets behind a burst are
  // marked as following.
  function automatic int modes_plan_bursts(pmap_frame frames[$], int unsigned burst_min,
                                           int unsigned burst_max, int unsigned spacing,
                                           ref bit following[int]);
    pmap_random loss;
    int position[string];
    int next_burst[string];
    int burst_left[string];
    bit after_burst[string];
    int bursts;
    loss = new(longint'(seed) * 7919 + 31);
    bursts = 0;
    foreach (frames[i]) begin
      string flow;
      flow = mixed_flow(frames[i]);
      if (!position.exists(flow)) begin
        position[flow] = 0;
        next_burst[flow] = int'(LOSS_SETTLE) + int'(loss.below(30));
        burst_left[flow] = 0;
        after_burst[flow] = 1'b0;
      end
      if (burst_left[flow] == 0 && position[flow] == next_burst[flow]) begin
        burst_left[flow] = int'(burst_min + loss.below(burst_max - burst_min + 1));
        bursts++;
      end
      if (burst_left[flow] > 0) begin
        ctx_withhold[i] = 1'b1;
        burst_left[flow]--;
        if (burst_left[flow] == 0) begin
          next_burst[flow] = position[flow] + 10 + int'(loss.below(spacing));
          after_burst[flow] = 1'b1;
        end
      end else if (after_burst[flow]) begin
        following[i] = 1'b1;
      end
      position[flow]++;
    end
    return bursts;
  endfunction

  function automatic string modes_miss(ctx_packet packet);
    ctx_packet peer;
    peer = packet.peer;
    if (!packet.delivered) return "not delivered on its own port";
    if (peer == null) return "never looped to the other port";
    if (!peer.released) return "looped and never released";
    if (peer.dropped) return "dropped on decompression";
    if (!peer.delivered) return "decompressed egress incomplete";
    if (peer.meta.mode != MODE_DECOMPRESS)
      return $sformatf("left with mode %s reason %s", peer.meta.mode.name(),
                       peer.meta.reason.name());
    return $sformatf("rebuilt %0d bytes of %0d, first difference at byte %0d", peer.out.size(),
                     packet.original.data.size(), peer.first_difference());
  endfunction

  // A decompressed frame that left is one whose CRC passed, so it must be the original.
  function automatic int modes_wrong_headers();
    int wrong;
    wrong = 0;
    foreach (ctx_fed[i]) begin
      ctx_packet peer;
      peer = ctx_fed[i].peer;
      if (peer == null || !peer.delivered || peer.meta.mode != MODE_DECOMPRESS) continue;
      if (peer.same_as_original()) continue;
      wrong++;
      fail($sformatf("%s passed its CRC on port %0d with a wrong header (format %0d, %s): %s",
                     ctx_fed[i].name(), peer.frame.port, peer.meta.format,
                     peer.meta.crc_outcome.name(), modes_miss(ctx_fed[i])));
    end
    checks++;
    return wrong;
  endfunction

  // share of the following packets rebuilt, every miss printed
  function automatic void modes_rate(string label, ctx_packet packets[$], bit following[int],
                                     int bursts, int unsigned burst_max);
    int total;
    int rebuilt;
    int by_profile[int];
    total = 0;
    rebuilt = 0;
    foreach (packets[i]) begin
      if (!following.exists(i)) continue;
      total++;
      if (ctx_reconstructed(packets[i])) begin
        int unsigned profile;
        profile = mixed_frame_profile(packets[i].original);
        rebuilt++;
        by_profile[profile] = by_profile.exists(profile) ? by_profile[profile] + 1 : 1;
        continue;
      end
      $display("MISS flow %s packet %s: %s", mixed_flow(packets[i].original), packets[i].name(),
               modes_miss(packets[i]));
    end
    $display("INFO %s: %0d bursts of up to %0d packets, %0d of %0d following packets rebuilt (%0.2f%%),%s",
             label, bursts, burst_max, rebuilt, total,
             total == 0 ? 0.0 : 100.0 * real'(rebuilt) / real'(total), modes_channel_summary());
    check(total > 0 && 100 * rebuilt >= 99 * total,
          $sformatf("%s: %0d of %0d packets after a loss burst rebuilt, fewer than 99%%", label,
                    rebuilt, total));
    foreach (KINDS_PROFILES[i])
      check(by_profile.exists(KINDS_PROFILES[i]),
            $sformatf("%s: no packet of %s rebuilt after a burst", label,
                      kinds_profile_name(KINDS_PROFILES[i])));
  endfunction

  // Elements still in the channel reach the block, then every accepted element is placed. The
  // counters of elements sent must match what left on m_fb_axis, kind by kind.
  task automatic modes_settle(output logic [31:0] value[GLOBAL_COUNTERS]);
    longint start;
    int received;
    start = cycle;
    while ((modes_hops.size() != 0 || fb_out_tvalid === 1'b1) && !finished) begin
      @(posedge clk);
      if (cycle - start > 4 * longint'(MODES_LONG_DELAY) + 20000) begin
        fail("feedback channel did not drain");
        break;
      end
    end
    feedback_settle();
    for (int i = 0; i < GLOBAL_COUNTERS; i++) read_global_counter(global_counter_e'(i), value[i]);
    received = int'(value[GCNT_FB_RX_ACK] + value[GCNT_FB_RX_NACK] +
                    value[GCNT_FB_RX_STATIC_NACK]);
    check(received + int'(value[GCNT_FB_IGNORE_RESERVED]) == fb_accepted,
          $sformatf("%0d elements accepted, counted %0d received and %0d reserved", fb_accepted,
                    received, value[GCNT_FB_IGNORE_RESERVED]));
    if (modes_loop_on) begin
      check(value[GCNT_FB_TX_ACK] == 32'(modes_seen[FB_ACK]) &&
            value[GCNT_FB_TX_NACK] == 32'(modes_seen[FB_NACK]) &&
            value[GCNT_FB_TX_STATIC_NACK] == 32'(modes_seen[FB_STATIC_NACK]),
            $sformatf("elements sent counted %0d/%0d/%0d, m_fb_axis carried %0d/%0d/%0d",
                      value[GCNT_FB_TX_ACK], value[GCNT_FB_TX_NACK],
                      value[GCNT_FB_TX_STATIC_NACK], modes_seen[FB_ACK], modes_seen[FB_NACK],
                      modes_seen[FB_STATIC_NACK]));
      check(modes_seen[FB_KIND_RESERVED] == 0,
            $sformatf("%0d elements of the reserved kind sent", modes_seen[FB_KIND_RESERVED]));
    end
    $display("INFO modes counters: received %0d/%0d/%0d, ignored no context %0d not compression %0d stale %0d reserved %0d, sent %0d/%0d/%0d, dropped %0d, mode changes %0d",
             value[GCNT_FB_RX_ACK], value[GCNT_FB_RX_NACK], value[GCNT_FB_RX_STATIC_NACK],
             value[GCNT_FB_IGNORE_NO_CTX], value[GCNT_FB_IGNORE_NOT_COMP],
             value[GCNT_FB_IGNORE_STALE], value[GCNT_FB_IGNORE_RESERVED], value[GCNT_FB_TX_ACK],
             value[GCNT_FB_TX_NACK], value[GCNT_FB_TX_STATIC_NACK], value[GCNT_FB_TX_DROP],
             value[GCNT_MODE_CHANGES]);
  endtask

  // O and R under loss bursts on the compressed path, every profile on both ports

  task automatic modes_loss(fb_mode_e mode);
    pmap_frame frames[$];
    ctx_packet packets[$];
    bit following[int];
    logic [31:0] value[GLOBAL_COUNTERS];
    int bursts;
    int unsigned burst_max;
    burst_max = mode == FB_MODE_R ? MODES_R_BURST_MAX : LOSS_BURST_MAX;
    modes_start(mode, mode == FB_MODE_R ? MODES_R_WINDOW : MODES_O_WINDOW, frames);
    modes_channel(seed % 2 == 1 ? 16 : 0, seed % 2 == 1 ? MODES_LONG_DELAY : 400, 5);
    bursts = modes_plan_bursts(frames, 1, burst_max, mode == FB_MODE_R ? 60 : 40, following);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(4000000);
    void'(mixed_check_sent(packets));
    void'(modes_wrong_headers());
    modes_rate($sformatf("%s loss", mode_name(mode)), packets, following, bursts, burst_max);
    modes_settle(value);
    check(value[GCNT_FB_TX_ACK] != 0, "the decompressor sent no ACK");
    check(value[GCNT_MODE_CHANGES] != 0, "no compressor context changed its mode");
  endtask

  task automatic test_modes_loss_o();
    modes_loss(FB_MODE_O);
  endtask

  task automatic test_modes_loss_r();
    modes_loss(FB_MODE_R);
  endtask

  // IPv4 flows whose IP ID stepped by one between two packets
  bit modes_id_steps[string];

  // change points of one flow: an offset (DTS or DID) or a dynamic field (TOS or traffic class)
  function automatic string modes_change(pmap_frame previous, pmap_frame frame);
    bit ipv6;
    int udp;
    ipv6 = mixed_ipv6(frame);
    if (ipv6 ? {previous.data[0][3:0], previous.data[1][7:4]} != {frame.data[0][3:0],
                                                                   frame.data[1][7:4]} :
        previous.data[1] != frame.data[1])
      return "dynamic";
    if (ipv6 || mixed_protocol(frame) != 8'd17) return "";
    udp = ip_header_bytes(frame);
    if (mixed_frame_profile(frame) == PROFILE_RTP_IPV4) begin
      logic [31:0] stamp;
      logic [31:0] stamp_before;
      stamp = {frame_word(frame, udp + 12), frame_word(frame, udp + 14)};
      stamp_before = {frame_word(previous, udp + 12), frame_word(previous, udp + 14)};
      if (stamp - stamp_before != 32'(VOICE_STRIDE) *
          32'(rtp_sequence(frame) - rtp_sequence(previous)))
        return "timestamp offset";
      if (ip_id_offset(frame) != ip_id_offset(previous)) return "IP ID offset";
      return "";
    end

    // the master SN of the other kinds moves by one per packet, so a stepping IP ID that jumps
    // moves DID
    if (frame_word(frame, 4) - frame_word(previous, 4) != 16'd1 &&
        modes_id_steps.exists(mixed_flow(frame)))
      return "IP ID offset";
    return "";
  endfunction

  // R with every offset and dynamic change of the RTP and UDP flows inside a burst longer than L
  task automatic test_modes_r_changes();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_frame last[string];
    int position[string];
    int covered[string];
    bit following[int];
    logic [31:0] value[GLOBAL_COUNTERS];
    int bursts;
    modes_start(FB_MODE_R, MODES_R_WINDOW, frames);
    modes_channel(16, 800, 0);
    bursts = 0;
    foreach (frames[i]) begin
      string flow;
      string change;
      flow = mixed_flow(frames[i]);
      change = last.exists(flow) ? modes_change(last[flow], frames[i]) : "";
      if (last.exists(flow) && !mixed_ipv6(frames[i]) &&
          frame_word(frames[i], 4) - frame_word(last[flow], 4) == 16'd1)
        modes_id_steps[flow] = 1'b1;
      last[flow] = frames[i];
      position[flow] = position.exists(flow) ? position[flow] + 1 : 0;
      if (change == "" || position[flow] < int'(LOSS_SETTLE)) continue;
      covered[change] = covered.exists(change) ? covered[change] + 1 : 1;
      bursts++;

      // the burst starts two packets ahead of the change and runs L + 3 to L + 12 past it
      begin
        int ahead;
        int behind;
        int seen;
        ahead = 2;
        behind = int'(MODES_R_WINDOW) + 3 + int'(rng.below(10));
        seen = 0;
        for (int k = i - 1; k >= 0 && seen < ahead; k--)
          if (mixed_flow(frames[k]) == flow) begin
            ctx_withhold[k] = 1'b1;
            seen++;
          end
        seen = 0;
        for (int k = i; k < frames.size() && seen < behind + 30; k++) begin
          if (mixed_flow(frames[k]) != flow) continue;
          if (seen < behind) ctx_withhold[k] = 1'b1;
          else following[k] = 1'b1;
          seen++;
        end
      end
    end
    foreach (covered[change])
      $display("INFO r changes: %0d bursts over a change (%s)", covered[change], change);
    check(covered.exists("dynamic") && covered.exists("timestamp offset") &&
          covered.exists("IP ID offset"),
          "modes_flows lacks a dynamic, timestamp offset or IP ID offset change to lose");
    foreach (following[i]) if (ctx_withhold.exists(i)) following.delete(i);

    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(4000000);
    void'(mixed_check_sent(packets));
    check(modes_wrong_headers() == 0, "a header rebuilt after a change lost in R differs from its original");
    modes_rate("R changes", packets, following, bursts, MODES_R_WINDOW + 14);
    modes_settle(value);
  endtask

  // O with L = 4: the first NACK of every failure lost, then the repair IR-DYNs lost as well.
  // After each burst the flow must be rebuilt again within MODES_RECOVERY of its packets and
  // stay rebuilt up to its next burst.
  function automatic void modes_recovery(string label, ctx_packet packets[$], bit following[int]);
    int misses[string];
    int late[string];
    int recovered[string];
    int flows;
    foreach (packets[i]) begin
      string flow;
      flow = mixed_flow(packets[i].original);
      if (ctx_withhold.exists(i) || packets[i].withheld) begin
        misses[flow] = 0;
        recovered[flow] = 0;
        continue;
      end
      if (!following.exists(i) || !misses.exists(flow)) continue;
      if (ctx_reconstructed(packets[i])) begin
        recovered[flow] = 1;
        continue;
      end
      misses[flow]++;
      if (recovered[flow] != 0 || misses[flow] > int'(MODES_RECOVERY)) begin
        late[flow] = late.exists(flow) ? late[flow] + 1 : 1;
        $display("MISS %s flow %s packet %s: %s (%0d misses since the burst)", label, flow,
                 packets[i].name(), modes_miss(packets[i]), misses[flow]);
      end
    end
    flows = 0;
    foreach (late[flow]) flows++;
    check(flows == 0, $sformatf("%s: %0d flows were not rebuilt within %0d packets of a burst",
                                label, flows, MODES_RECOVERY));
  endfunction

  task automatic modes_o_nack(bit lose_repair);
    pmap_frame frames[$];
    ctx_packet packets[$];
    bit following[int];
    logic [31:0] value[GLOBAL_COUNTERS];
    int bursts;
    string label;
    label = lose_repair ? "O repair lost" : "O NACK lost";
    modes_start(FB_MODE_O, MODES_R_WINDOW, frames);
    modes_channel(16, 120, 0);
    modes_nack_first = 1'b1;
    modes_nacks_lost = 0;
    modes_last_nack.delete();
    if (lose_repair) begin
      modes_repair_loss = 1'b1;
      modes_repair_count = int'(MODES_R_WINDOW);
    end
    bursts = modes_plan_bursts(frames, MODES_R_WINDOW + 2, LOSS_BURST_MAX, 60, following);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(4000000);
    modes_nack_first = 1'b0;
    void'(mixed_check_sent(packets));
    void'(modes_wrong_headers());
    modes_recovery(label, packets, following);
    modes_settle(value);
    $display("INFO %s: %0d bursts, %0d first NACKs lost, %0d repair IR-DYNs lost", label, bursts,
             modes_nacks_lost, modes_repairs_lost);
    check(modes_nacks_lost > 0, "no NACK was lost on the channel");
    if (lose_repair) check(modes_repairs_lost > 0, "no repair IR-DYN was lost");
  endtask

  task automatic test_modes_o_nack();
    modes_o_nack(1'b0);
  endtask

  task automatic test_modes_o_repair();
    modes_o_nack(1'b1);
  endtask

  // one voice flow as the context programme compresses it, built from a frame of a case
  function automatic perf_flow modes_voice_flow(pmap_frame first);
    perf_flow flow;
    flow = new(first, 0);
    flow.from_template();
    return flow;
  endfunction

  function automatic pmap_frame modes_next(perf_flow flow, int unsigned gap);
    pmap_frame frame;
    byte unsigned data[];
    perf_build(flow, flow.template.data.size(), data);
    perf_advance(flow);
    frame = new(flow.template.port, flow.template.carrier, flow.template.direction, gap, data, "",
                -1);
    return frame;
  endfunction

  localparam int unsigned MODES_REUSE_PACKETS = 240;
  localparam int unsigned MODES_REFRESH = 32;

  // R at the far end. Flow A reaches full and is deleted, and flow B learns A's location while
  // the far end still holds A's static fields. Every IR of B among its first 3L packets is lost.
  // B must come to be rebuilt with its own fields and stay so, and no header may be wrong.
  task automatic test_modes_r_reuse();
    pmap_frame first[$];
    pmap_frame collide[$];
    pmap_frame candidates[$][$];
    pmap_frame flow_b[$];
    ctx_packet first_packets[$];
    ctx_packet b_packets[$];
    pmap_model_fields_pkg::key_word_t key;
    pmap_profile_t profile;
    perf_flow builder;
    logic [31:0] value[GLOBAL_COUNTERS];
    int location;
    int chosen;
    int rebuilt_from;

    ctx_start("reuse_first", first);
    load_case("reuse_collide", collide);
    modes_clear();
    profile = context_profile(PROFILE_VOICE);
    profile.refresh_packets = 16'(MODES_REFRESH);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_VOICE * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(profile)));
    modes_decompressor(FB_MODE_R, 1);
    commit_tables();
    modes_channel(8, 64, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 100, 0);
    ctx_stream = 1'b1;

    ctx_queue(first, first_packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);

    // the elements of flow A are placed before the delete, which the model would run first
    modes_settle(value);
    location = int'(first_packets[0].meta.ctx_id);
    context_readout(32'(location), key);
    context_command(CTX_OP_DELETE);

    split_flows(collide, candidates);
    chosen = -1;
    foreach (candidates[c])
      if (chosen < 0 && pmap_model_fields_pkg::bucket_of(reuse_key(candidates[c][0], PROFILE_VOICE),
                                                         0) == location)
        chosen = c;
    if (chosen < 0) begin
      fail($sformatf("no flow of reuse_collide shares way 0 bucket %0d", location));
      return;
    end
    builder = modes_voice_flow(candidates[chosen][0]);
    for (int i = 0; i < int'(MODES_REUSE_PACKETS); i++)
      flow_b.push_back(modes_next(builder, rng.below(3)));
    modes_ir_flow = mixed_flow(flow_b[0]);
    modes_ir_until = 3 * int'(VOICE_WINDOW);
    ctx_queue(flow_b, b_packets);
    drain(400000);

    check(b_packets[0].meta.ctx_id == ctx_id_t'(location) && b_packets[0].meta.ctx_valid,
          $sformatf("flow B learned context %0d, expected A's %0d", b_packets[0].meta.ctx_id,
                    location));
    check(modes_irs_lost > 0, "no IR of flow B was lost");
    void'(modes_wrong_headers());
    rebuilt_from = -1;
    foreach (b_packets[i]) begin
      if (b_packets[i].withheld) continue;
      if (!ctx_reconstructed(b_packets[i])) rebuilt_from = -1;
      else if (rebuilt_from < 0) rebuilt_from = i;
    end
    check(rebuilt_from >= 0 && rebuilt_from < int'(MODES_REUSE_PACKETS) - 40,
          $sformatf("flow B was not rebuilt for good (from packet %0d of %0d)", rebuilt_from,
                    MODES_REUSE_PACKETS));
    if (rebuilt_from >= 0) begin
      int compressed;
      compressed = 0;
      for (int i = rebuilt_from; i < b_packets.size(); i++)
        if (b_packets[i].packet_type() == MODES_TYPE_COMPRESSED) compressed++;
      check(compressed > 0, "flow B never reached full after it was rebuilt");
      $display("INFO r reuse: flow B at context %0d lost %0d IRs, rebuilt from packet %0d, %0d compressed after",
               location, modes_irs_lost, rebuilt_from, compressed);
    end
    modes_settle(value);
  endtask

  // Elements about a previous occupant of a location, every kind, with the mode R and SN values
  // of the new flow, sent after the new flow learned it. The channel is cut, so no element of
  // the new flow reaches it. Each is ignored as stale, the new flow keeps the mode U, and no
  // header is wrong.
  int unsigned modes_stale_sent;

  function automatic int unsigned modes_tag_of(ctx_packet packet);
    if (packet.packet_type() == MODES_TYPE_IR && packet.out.size() > 3)
      return int'(packet.out[3][3:0]);
    if (packet.packet_type() == MODES_TYPE_IR_DYN && packet.out.size() > 7)
      return int'(packet.out[7][3:0]);
    return 0;
  endfunction

  task automatic modes_send_stale(int location, int unsigned tag, ctx_packet packets[$]);
    for (int i = 0; i < packets.size() && i < 24; i++) begin
      fb_element_t element;
      element = fb_element(32'(location), fb_kind_e'(i % 3), FB_MODE_R);
      element.incarnation = FB_INCARNATION_W'(tag);
      element.sn = rtp_sequence(packets[i].original);
      // a tag of zero is the one kind of element applied whatever the tag
      if (tag == 0 && element.kind == FB_STATIC_NACK) element.kind = FB_ACK;
      fb_queue.push_back(element);
      modes_stale_sent++;
    end
  endtask

  // tag of the newest IR or IR-DYN the compressor sent from one location
  function automatic int unsigned modes_last_tag(int location);
    for (int i = ctx_order.size() - 1; i >= 0; i--)
      if (ctx_order[i].frame == ctx_order[i].original && ctx_order[i].delivered &&
          int'(ctx_order[i].meta.ctx_id) == location &&
          (ctx_order[i].packet_type() == MODES_TYPE_IR ||
           ctx_order[i].packet_type() == MODES_TYPE_IR_DYN))
        return modes_tag_of(ctx_order[i]);
    return 0;
  endfunction

  task automatic modes_stale_round(string label, pmap_frame flow[$], int location,
                                   int unsigned tag);
    ctx_packet packets[$];
    int compressed_before;
    int dynamic;
    ctx_queue(flow, packets);
    tx_enable = '{1'b1, 1'b1};
    while (!(packets.size() > 4 && packets[4].released) && !finished) @(posedge clk);
    modes_send_stale(location, tag, packets);
    drain(400000);

    // Elements behind the last packet are placed now, while the entry is live, rather than by
    // the next round's first packet after the entry has timed out.
    feedback_settle();
    check(packets[0].meta.ctx_id == ctx_id_t'(location),
          $sformatf("%s: flow learned context %0d, expected %0d", label, packets[0].meta.ctx_id,
                    location));
    check(modes_tag_of(packets[0]) != tag || tag == 0,
          $sformatf("%s: the new flow took the old tag %0d", label, tag));
    dynamic = 0;
    compressed_before = 0;
    foreach (packets[i]) begin
      if (packets[i].packet_type() == MODES_TYPE_COMPRESSED) compressed_before++;
      else if (compressed_before > 0 && packets[i].packet_type() == MODES_TYPE_IR_DYN) dynamic++;
    end
    check(dynamic == 0, $sformatf("%s: %0d IR-DYNs after the flow went full, a stale element moved it",
                                  label, dynamic));
    $display("INFO stale %s: context %0d old tag %0d new tag %0d", label, location, tag,
             modes_tag_of(packets[0]));
  endtask

  task automatic test_modes_stale();
    pmap_frame first[$];
    pmap_frame again[$];
    ctx_packet first_packets[$];
    pmap_model_fields_pkg::key_word_t key;
    perf_flow builder;
    logic [31:0] value[GLOBAL_COUNTERS];
    logic [31:0] stale_before;
    int location;
    int unsigned tag;

    ctx_start("reuse_first", first);
    load_case("reuse_restart", again);
    modes_clear();
    modes_decompressor(FB_MODE_R, 1);
    commit_tables();
    modes_channel(8, 64, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 100, 0);
    ctx_stream = 1'b1;
    modes_stale_sent = 0;

    ctx_queue(first, first_packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);

    // the elements of the first flow are placed before the delete, which the model would run first
    modes_settle(value);
    location = int'(first_packets[0].meta.ctx_id);
    tag = modes_tag_of(first_packets[0]);
    modes_loop_cut = 1'b1;

    // the entries learned from here on expire two epochs after their last packet
    write_profile_timeout(PROFILE_VOICE, 2);
    commit_tables();

    // delete, then the same key from new sequence fields
    context_readout(32'(location), key);
    context_command(CTX_OP_DELETE);
    modes_stale_round("after a delete", again, location, tag);

    // timeout of the restarted flow, then the same key again
    tag = modes_last_tag(location);
    wait_cycles(4 * int'(TABLE_LOCATIONS));
    builder = modes_voice_flow(again[again.size()-1]);
    perf_advance(builder);
    begin
      pmap_frame flow[$];
      for (int i = 0; i < 40; i++) flow.push_back(modes_next(builder, 1));
      modes_stale_round("after a timeout", flow, location, tag);
    end
    tag = modes_last_tag(location);
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_before);
    check(stale_before != 0, "no stale element was counted after the delete and the timeout");

    // reset of the block, with the state memory kept
    apply_reset(8);
    wait_init_done();
    program_defaults();
    program_context();
    modes_decompressor(FB_MODE_R, 1);
    commit_tables();
    ctx_clear();
    ctx_tracking = 1'b1;
    ctx_stream = 1'b1;
    modes_channel_clear();
    modes_channel(8, 64, 0);
    modes_loop_cut = 1'b1;
    begin
      pmap_frame flow[$];
      for (int i = 0; i < 40; i++) flow.push_back(modes_next(builder, 1));
      modes_stale_round("after a reset", flow, location, tag);
    end
    modes_settle(value);
    check(value[GCNT_MODE_CHANGES] == 0,
          $sformatf("%0d mode changes after the reset, every element was stale",
                    value[GCNT_MODE_CHANGES]));
    void'(modes_wrong_headers());
    $display("INFO stale: %0d stale elements sent", modes_stale_sent);
  endtask

  // R with the channel cut for more than 16,384 packets of one flow, then a burst. Past the
  // limit the flow leaves only as IR-DYN and IR until its ACKs come back.
  localparam int unsigned MODES_CUT_PACKETS = MODES_R_LIMIT + 600;
  localparam int unsigned MODES_CUT_BURST = 150;
  localparam int unsigned MODES_CUT_MARGIN = 400;

  task automatic test_modes_r_cut();
    pmap_frame first[$];
    pmap_frame frames[$];
    ctx_packet packets[$];
    perf_flow builder;
    logic [31:0] value[GLOBAL_COUNTERS];
    int cut_from;
    int cut_to;
    int last_lost;
    int narrow;
    int total;
    int rebuilt;

    ctx_start("reuse_first", first);
    modes_clear();
    modes_decompressor(FB_MODE_R, 1);
    commit_tables();
    modes_channel(8, 200, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    ctx_stream = 1'b1;
    egress_keep_bytes = 1'b0;

    // the case's own frames first, so the header script has frames of a case to parse
    frames = first;
    builder = modes_voice_flow(first[first.size()-1]);
    perf_advance(builder);
    while (frames.size() < 300 + int'(MODES_CUT_PACKETS) + int'(MODES_CUT_BURST) + 300)
      frames.push_back(modes_next(builder, 0));
    cut_from = 300;
    cut_to = cut_from + int'(MODES_CUT_PACKETS);
    for (int i = cut_to; i < cut_to + int'(MODES_CUT_BURST); i++) ctx_withhold[i] = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    while (!packets[cut_from].released && !finished) @(posedge clk);
    modes_loop_cut = 1'b1;
    last_lost = cut_to + int'(MODES_CUT_BURST);
    while (!packets[last_lost].released && !finished) @(posedge clk);
    modes_loop_cut = 1'b0;
    drain(4000000);

    void'(modes_wrong_headers());
    narrow = 0;
    for (int i = cut_from + int'(MODES_R_LIMIT) + int'(MODES_CUT_MARGIN); i < cut_to; i++)
      if (packets[i].packet_type() == MODES_TYPE_COMPRESSED) narrow++;
    check(narrow == 0, $sformatf("%0d compressed packets more than %0d packets into the cut",
                                 narrow, MODES_R_LIMIT));
    total = 0;
    rebuilt = 0;
    for (int i = cut_to + int'(MODES_CUT_BURST); i < packets.size(); i++) begin
      total++;
      if (ctx_reconstructed(packets[i])) rebuilt++;
      else if (total <= 20) $display("MISS %s: %s", packets[i].name(), modes_miss(packets[i]));
    end
    $display("INFO r cut: %0d packets with the channel cut, a burst of %0d, %0d of %0d after it rebuilt",
             MODES_CUT_PACKETS, MODES_CUT_BURST, rebuilt, total);
    check(100 * rebuilt >= 99 * total, "fewer than 99% of the packets after the burst rebuilt");
    modes_settle(value);
  endtask

  // U to O to R and back to U by commits of the decompressor's profile while port 0 compresses.
  // The far end holds off while each commit runs, so no decompressed packet meets the flip.
  task automatic modes_commit_mode(fb_mode_e mode);
    longint start;
    tx_enable[1] = 1'b0;
    start = cycle;
    while ((tx_frame[1] != null || admit_pending[1].size() != 0 || ctx_flying[1].size() != 0) &&
           !finished) begin
      @(posedge clk);
      if (cycle - start > 100000) break;
    end
    modes_decompressor(mode, MODES_ACK_INTERVAL);
    commit_tables();
    tx_enable[1] = 1'b1;
  endtask

  task automatic test_modes_changes();
    pmap_frame all[$];
    pmap_frame frames[$];
    ctx_packet packets[$];
    logic [31:0] value[GLOBAL_COUNTERS];
    fb_mode_e order[3] = '{FB_MODE_O, FB_MODE_R, FB_MODE_U};
    int flows[string];
    modes_start(FB_MODE_U, MODES_R_WINDOW, all);
    foreach (all[i])
      if (all[i].port == 0) begin
        frames.push_back(all[i]);
        flows[mixed_flow(all[i])] = 1;
      end
    modes_channel(8, 400, 0);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    foreach (order[m]) begin
      int target;
      target = (m + 1) * frames.size() / 4;
      while (!packets[target].released && !finished) @(posedge clk);
      modes_commit_mode(order[m]);
      $display("INFO mode changes: decompressor profile in %s from packet %0d", mode_name(order[m]),
               target);
    end
    drain(4000000);
    void'(mixed_check_sent(packets));
    void'(ctx_check_loopback());
    void'(modes_wrong_headers());
    modes_settle(value);
    check(value[GCNT_MODE_CHANGES] == 32'(3 * flows.size()),
          $sformatf("GCNT_MODE_CHANGES %0d, expected three for each of %0d flows",
                    value[GCNT_MODE_CHANGES], flows.size()));
  endtask

  // Packets of one context from both ports on consecutive cycles with its own elements looped
  // back at once and extra elements of every kind, mode and tag for it among them, beside
  // elements for an empty location, a decompression entry, a stash index and reserved codes.
  task automatic test_modes_meet();
    pmap_frame frames[$];
    ctx_packet packets[$];
    logic [31:0] value[GLOBAL_COUNTERS];
    int unsigned decompression_id;
    int contexts[int];
    modes_start(FB_MODE_R, MODES_R_WINDOW, frames);
    frames.delete();
    load_case("ctx_both_ports", frames);
    insert_decompression(rng.below(1 << 12), decompression_id);
    modes_channel(0, 0, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    fb_interval = 0;
    while (!packets[packets.size()-1].released && !finished) begin
      @(posedge clk);
      foreach (packets[i]) if (packets[i].delivered) contexts[int'(packets[i].meta.ctx_id)] = 1;
      if (fb_queue.size() < 8 && rng.chance(60)) begin
        int picked;
        int index;
        picked = int'(rng.below(contexts.size() + 4));
        index = 0;
        if (picked < contexts.size()) begin
          foreach (contexts[id]) if (index++ == picked) queue_element(id, 1'b1);
        end else begin
          case (picked - contexts.size())
            0: queue_element(empty_id(), 1'b1);
            1: queue_element(decompression_id, 1'b1);
            2: queue_element(stash_id(rng.below(STASH_DEPTH)), 1'b1);
            default: queue_element(stash_id(STASH_DEPTH + rng.below(4)), 1'b1);
          endcase
        end
      end
    end
    drain(400000);
    void'(modes_wrong_headers());
    modes_settle(value);
    check(value[GCNT_FB_IGNORE_NO_CTX] != 0 && value[GCNT_FB_IGNORE_NOT_COMP] != 0 &&
          value[GCNT_FB_IGNORE_RESERVED] != 0,
          "elements for no context, a decompression entry and reserved codes were not all counted");
  endtask

  // The far end holds m_fb_axis_tready low for thousands of cycles while R flows draw an ACK
  // for every packet: the output FIFO fills, the rest is dropped and counted, and every packet
  // still leaves at 48 cycles. Then s_fb_axis is held full, and the block is reset with elements
  // in both FIFOs.
  localparam int unsigned MODES_HOLD_CYCLES = 6000;

  task automatic test_modes_fifos();
    pmap_frame frames[$];
    ctx_packet packets[$];
    logic [31:0] value[GLOBAL_COUNTERS];
    logic [31:0] status;
    int live[$];
    longint start;
    int seen_after_reset;
    modes_start(FB_MODE_R, MODES_R_WINDOW, frames);
    modes_decompressor(FB_MODE_R, 1);
    commit_tables();
    modes_channel(8, 200, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 5, 3, 100, 0);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};

    // output held off under traffic
    while (!packets[frames.size() / 4].released && !finished) @(posedge clk);
    fb_out_tready <= 1'b0;
    wait_cycles(MODES_HOLD_CYCLES);
    fb_out_tready <= 1'b1;
    read_global_counter(GCNT_FB_TX_DROP, value[GCNT_FB_TX_DROP]);
    check(value[GCNT_FB_TX_DROP] != 0, "no element dropped while m_fb_axis_tready was low");
    axil_read(REG_IRQ_STATUS, status);
    check(status[IRQ_FB_DROP_BIT], "IRQ_FB_DROP not set after elements were dropped");
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_FB_DROP_BIT);

    // input held full by elements for live contexts
    while (!packets[frames.size() / 2].released && !finished) @(posedge clk);
    foreach (packets[i]) if (packets[i].delivered && packets[i].meta.ctx_valid) live.push_back(i);
    fb_interval = 0;
    start = fb_ready_low;
    for (int i = 0; i < 400; i++)
      queue_element(int'(packets[live[rng.below(live.size())]].meta.ctx_id));
    while (fb_queue.size() != 0 && !finished) @(posedge clk);
    check(fb_ready_low - start > 100,
          $sformatf("s_fb_axis_tready low in %0d cycles of a flood of 400 elements",
                    fb_ready_low - start));
    drain(4000000);
    void'(modes_wrong_headers());
    modes_settle(value);

    // both FIFOs full at the reset
    modes_loop_on = 1'b0;
    fb_out_tready <= 1'b0;
    ctx_clear();
    ctx_tracking = 1'b1;
    ctx_mixed = 1'b1;
    packets.delete();
    begin
      pmap_frame replay[$];
      foreach (frames[i])
        if (i < frames.size() / 4)
          replay.push_back(clone_frame(frames[i], frames[i].port, frames[i].carrier, frames[i].gap));
      ctx_queue(replay, packets);
    end
    while (!packets[frames.size() / 8].released && !finished) @(posedge clk);
    for (int i = 0; i < 64; i++) queue_element(empty_id());
    start = cycle;
    while (!(fb_out_tvalid === 1'b1 && fb_in_tready === 1'b0) && cycle - start < 200 && !finished)
      @(posedge clk);
    check(fb_out_tvalid === 1'b1 && fb_in_tready === 1'b0,
          "the FIFOs were not both holding elements before the reset");
    apply_reset(8);
    fb_out_tready <= 1'b1;
    seen_after_reset = 0;
    repeat (2000) begin
      @(posedge clk);
      if (fb_out_tvalid === 1'b1) seen_after_reset++;
    end
    check(seen_after_reset == 0,
          $sformatf("m_fb_axis_tvalid high in %0d cycles after the reset with no traffic",
                    seen_after_reset));
    wait_init_done();
    program_defaults();
    frames.delete();
    modes_start(FB_MODE_R, MODES_R_WINDOW, frames);
    modes_channel(8, 200, 0);
    frames = frames[0:frames.size()/4];
    packets.delete();
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(4000000);
    void'(ctx_check_loopback());
    void'(modes_wrong_headers());
    modes_settle(value);
  endtask

  // An element offered in every cycle beside the throughput sweep, from the moment the slot frame
  // has been found, because an element in a slot would hide it. Every element names the last
  // table location, so it takes its slot and at most asks a context for the mode it has.
  initial modes_element_load = $test$plusargs("feedback_load") != 0;
