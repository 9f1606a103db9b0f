  // short timeouts of the context programme's profiles, in epochs
  localparam int unsigned EDGE_TIMEOUT = 1;
  localparam int unsigned REFRESH_TIMEOUT = 2;
  localparam int unsigned REPAIR_TIMEOUT = 3;

  // 60 s in epochs of 16,384 cycles at 575 MHz
  localparam int unsigned LONG_TIMEOUT = 2_105_713;
  localparam int unsigned LONG_TIMEOUT_W = 23;
  localparam int unsigned KEY_EXPIRY_WORD = 13;
  localparam int unsigned KEY_EXPIRY_W = 24;

  localparam longint SWEEP = longint'(TABLE_LOCATIONS);
  localparam int unsigned POLL_INTERVAL = 32;

  function automatic longint context_position(int unsigned id);
    if (id[CTX_ID_W-1]) return longint'(id[CTX_ID_W-2:0]) * longint'(STASH_STRIDE);
    return longint'(id);
  endfunction

  // enabled cycle in which the sweep visits a position in an epoch counted from reset
  function automatic longint visit_cycle(longint epoch, longint position);
    return sweep_base_cycle - sweep_base + epoch * SWEEP + position;
  endfunction

  // expiry epoch, counted from reset, of a touch at its lookup decision
  function automatic longint touch_expiry(longint decision, longint position, longint timeout);
    longint now;
    now = sweep_at(decision);
    return now / SWEEP + timeout + (position < now % SWEEP ? 1 : 0);
  endfunction

  function automatic longint timeout_visit(longint decision, longint position, longint timeout);
    return visit_cycle(touch_expiry(decision, position, timeout), position);
  endfunction

  // the next visit of a position at or after an enabled cycle
  function automatic longint next_visit(longint from, longint position);
    longint visit;
    visit = visit_cycle(sweep_at(from) / SWEEP, position);
    if (visit < from) visit += SWEEP;
    return visit;
  endfunction

  function automatic longint decision_of(ctx_packet packet);
    return packet.admit_cycle + longint'(LOOKUP_STAGE);
  endfunction

  task automatic set_profile_timeouts(int unsigned profiles[$], int unsigned timeouts[$]);
    foreach (profiles[i]) begin
      pmap_profile_t profile;
      profile_raw_t raw;
      profile = context_profile(profiles[i]);
      profile.timeout = '0;
      raw = pmap_profile_word(profile);
      raw[32*PROFILE_TIMEOUT_WORD+:LONG_TIMEOUT_W] = LONG_TIMEOUT_W'(timeouts[i]);
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(profiles[i] * PROFILE_STRIDE), PROFILE_WORDS,
                  256'(raw));
    end
    commit_tables();
  endtask

  // frames sent to reach S0 at a chosen enabled cycle; the lead of each port is the push to S0
  // delay of the last frame sent this way on it
  int unsigned timed_lead[PORTS] = '{4, 4};
  ctx_packet   timed_packet[PORTS];
  longint      timed_push[PORTS];

  task automatic send_timed(pmap_frame frame, int port, longint s0, output ctx_packet packet);
    if (timed_packet[port] != null && timed_packet[port].entered)
      timed_lead[port] = int'(timed_packet[port].admit_cycle - timed_push[port]);
    while (enabled_cycle < s0 - longint'(timed_lead[port]) && !finished) @(posedge clk);
    timed_push[port] = enabled_cycle;
    packet = ctx_send(clone_frame(frame, port, frame.carrier, 0), frame);
    timed_packet[port] = packet;
  endtask

  // waits for an enabled cycle, reading GCNT_TIMEOUTS on the way; every read is checked against
  // the model, and the cycles the count was seen to rise are kept
  logic [31:0] timeouts_seen = '0;
  longint      timeouts_seen_cycle[$];

  task automatic wait_polling(longint deadline);
    logic [31:0] value;
    while (enabled_cycle + 3 * longint'(POLL_INTERVAL) < deadline && !finished) begin
      axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
      while (timeouts_seen < value) begin
        timeouts_seen_cycle.push_back(axil_sample_enabled);
        timeouts_seen++;
      end
      wait_cycles(POLL_INTERVAL);
    end
    while (enabled_cycle < deadline && !finished) @(posedge clk);
  endtask

  // the order of a set of cycles, earliest first
  function automatic void order_by(longint key[$], ref int order[$]);
    order.delete();
    foreach (key[i]) begin
      int at;
      at = order.size();
      while (at > 0 && key[order[at-1]] > key[i]) at--;
      order.insert(at, i);
    end
  endfunction

  // Flows of three profiles with timeouts of 1, 2 and 3 epochs are touched once just before and
  // once just after the sweep passes their entry. A probe just before the timing-out visit must
  // hit and one just after must learn anew, so the entry counts as free between them. A flow of
  // the 60 s profile is read out to check its stored expiry.
  task automatic test_timeout_bounds();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    pmap_frame long_frames[$];
    ctx_packet learned[$];
    ctx_packet touch[$];
    ctx_packet probe[$];
    ctx_packet long_packets[$];
    longint target[$];
    longint visit[$];
    int order[$];
    int unsigned timeout[$];
    real worst_sweeps;
    longint worst_cycles;
    pmap_model_fields_pkg::key_word_t key;

    ctx_start("timeout_bounds", frames);
    load_case("reuse_first", long_frames);
    set_profile_timeouts('{PROFILE_EDGE, PROFILE_REFRESH, PROFILE_REPAIR, PROFILE_VOICE},
                         '{EDGE_TIMEOUT, REFRESH_TIMEOUT, REPAIR_TIMEOUT, LONG_TIMEOUT});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    split_flows(frames, flows);
    if (flows.size() != 12) begin
      fail($sformatf("timeout_bounds holds %0d flows, expected 12", flows.size()));
      return;
    end

    // learn every flow, and the 60 s flow
    foreach (flows[f]) begin
      learned.push_back(ctx_send(flows[f][0], flows[f][0]));
      timeout.push_back(f < 4 ? EDGE_TIMEOUT : f < 8 ? REFRESH_TIMEOUT : REPAIR_TIMEOUT);
    end
    long_packets.push_back(ctx_send(long_frames[0], long_frames[0]));
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    foreach (learned[f])
      check(learned[f].delivered && learned[f].packet_type() == int'(PMAP_PACKET_IR),
            $sformatf("%s did not learn its context", learned[f].name()));

    // the 60 s expiry as stored, E + T (+1 past the pointer) mod 2**24
    begin
      logic [31:0] word;
      longint position;
      longint expected;
      position = context_position(long_packets[0].meta.ctx_id);
      expected = touch_expiry(decision_of(long_packets[0]), position, LONG_TIMEOUT);
      context_readout(long_packets[0].meta.ctx_id, key);
      word = key[32*KEY_EXPIRY_WORD+:32];
      check(word[KEY_EXPIRY_W-1:0] == KEY_EXPIRY_W'(expected) && word[31:KEY_EXPIRY_W] == '0,
            $sformatf("60 s context expiry word %08h, expected %06h", word,
                      KEY_EXPIRY_W'(expected)));
      $display("INFO 60 s timeout: touch in epoch %0d at pointer %0d, stored expiry %0d",
               sweep_at(decision_of(long_packets[0])) / SWEEP,
               sweep_at(decision_of(long_packets[0])) % SWEEP, word[KEY_EXPIRY_W-1:0]);
    end

    // last touch of flows 0 and 1 of each profile just before the sweep reaches the entry,
    // of flows 2 and 3 just after
    foreach (flows[f]) begin
      longint position;
      longint passing;
      position = context_position(learned[f].meta.ctx_id);
      passing = next_visit(enabled_cycle + 400, position);
      target.push_back(f % 4 < 2 ? passing - 40 : passing + 12);
    end
    order_by(target, order);
    foreach (order[i]) touch.push_back(null);
    foreach (order[i]) begin
      int f;
      f = order[i];
      wait_polling(target[f] - longint'(LOOKUP_STAGE) - 40);
      send_timed(flows[f][1], f % 2, target[f] - longint'(LOOKUP_STAGE), touch[f]);
    end
    drain(100000);

    // probes just before the timing-out visit of flows 0 and 2, just after it for 1 and 3
    target.delete();
    foreach (flows[f]) begin
      longint position;
      position = context_position(learned[f].meta.ctx_id);
      if (!touch[f].entered) begin
        fail($sformatf("%s was never admitted", touch[f].name()));
        return;
      end
      visit.push_back(timeout_visit(decision_of(touch[f]), position, timeout[f]));
      target.push_back(f % 2 == 0 ? visit[f] - 30 : visit[f] + 10);
    end
    order_by(target, order);
    foreach (order[i]) probe.push_back(null);
    foreach (order[i]) begin
      int f;
      f = order[i];
      wait_polling(target[f] - longint'(LOOKUP_STAGE) - 40);
      send_timed(flows[f][2], f % 2, target[f] - longint'(LOOKUP_STAGE), probe[f]);
    end
    drain(100000);

    // the 60 s flow is still live several epochs after its touch
    begin
      logic [31:0] learned_before;
      logic [31:0] learned_after;
      read_port_counter(0, CNT_LEARN, learned_before);
      long_packets.push_back(ctx_send(long_frames[1], long_frames[1]));
      drain(100000);
      read_port_counter(0, CNT_LEARN, learned_after);
      check(long_packets[1].delivered &&
            long_packets[1].meta.ctx_id == long_packets[0].meta.ctx_id &&
            learned_after == learned_before,
            $sformatf("%s with the 60 s timeout did not hit its context %0d epochs after learning",
                      long_packets[1].name(),
                      (decision_of(long_packets[1]) - decision_of(long_packets[0])) / SWEEP));
    end
    $display("INFO 60 s timeout: hit %0d epochs after the touch",
             (decision_of(long_packets[1]) - decision_of(long_packets[0])) / SWEEP);

    worst_cycles = 0;
    foreach (flows[f]) begin
      longint delay;
      longint offset;
      bit hit;
      delay = visit[f] - decision_of(touch[f]);
      offset = decision_of(probe[f]) - visit[f];
      hit = probe[f].delivered && probe[f].packet_type() != int'(PMAP_PACKET_IR);
      check(delay >= longint'(timeout[f]) * SWEEP && delay <= longint'(timeout[f] + 1) * SWEEP,
            $sformatf("%s: entry free %0d cycles after its last touch with a timeout of %0d sweeps",
                      touch[f].name(), delay, timeout[f]));
      check(probe[f].delivered && probe[f].meta.ctx_id == learned[f].meta.ctx_id &&
            hit == (offset <= 0),
            $sformatf("%s: probe %0d cycles from the timing-out visit %s, expected to %s",
                      probe[f].name(), offset, hit ? "hit" : "learned anew",
                      offset <= 0 ? "hit" : "learn anew"));
      if (delay > worst_cycles) worst_cycles = delay;
      $display("INFO timeout %0d: %s touched %0s its visit, free %0d cycles (%0.4f sweeps) later, probe at %0d %s",
               timeout[f], touch[f].name(), f % 4 < 2 ? "before" : "after", delay,
               real'(delay) / real'(SWEEP), offset, hit ? "hit" : "learned anew");
    end

    // the count of every timeout shows within the model's window; the last one settles here
    wait_polling(enabled_cycle + 8 * longint'(POLL_INTERVAL));
    worst_sweeps = real'(worst_cycles) / real'(SWEEP);
    $display("INFO timeout bounds: worst delay from last touch to free %0d cycles, %0.4f sweeps; %0d timeouts counted",
             worst_cycles, worst_sweeps, timeouts_seen);
    foreach (timeouts_seen_cycle[i])
      $display("INFO timeout count %0d seen in enabled cycle %0d", i + 1, timeouts_seen_cycle[i]);
  endtask

  // A timeout expiring around the cycle a packet of its context reaches its lookup decision, on
  // each port and up to three cycles either side, with a second packet of the context 1, 2 or 3
  // cycles behind on the other port.
  task automatic test_timeout_race();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    ctx_packet learned[$];
    ctx_packet first[$];
    ctx_packet second[$];
    longint visit[$];
    int order[$];
    int covered[string];
    longint last;
    int sent;
    int relearned;

    ctx_start("timeout_race", frames);
    set_profile_timeouts('{PROFILE_EDGE}, '{EDGE_TIMEOUT});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    split_flows(frames, flows);
    foreach (flows[f]) learned.push_back(ctx_send(flows[f][0], flows[f][0]));
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    foreach (flows[f]) begin
      visit.push_back(timeout_visit(decision_of(learned[f]),
                                    context_position(learned[f].meta.ctx_id), EDGE_TIMEOUT));
      first.push_back(null);
      second.push_back(null);
    end
    order_by(visit, order);

    last = 0;
    sent = 0;
    foreach (order[i]) begin
      int f;
      int offset;
      int port;
      int behind;
      f = order[i];
      if (visit[f] - last < 40) continue;
      offset = sent % 9 - 4;
      port = (sent / 9) % 2;
      behind = 1 + (sent / 18) % 3;
      sent++;
      last = visit[f];
      wait_polling(visit[f] + offset - longint'(LOOKUP_STAGE) - 40);
      send_timed(flows[f][1], port, visit[f] + offset - longint'(LOOKUP_STAGE), first[f]);
      send_timed(flows[f][2], 1 - port, visit[f] + offset + behind - longint'(LOOKUP_STAGE),
                 second[f]);
    end
    drain(100000);

    relearned = 0;
    foreach (flows[f]) begin
      longint offset;
      longint distance;
      string name;
      if (first[f] == null) continue;
      offset = decision_of(first[f]) - visit[f];
      distance = second[f].admit_cycle - first[f].admit_cycle;
      name = first[f].name();
      if (offset > 0) relearned++;
      if (offset <= 0)
        check(first[f].delivered && first[f].packet_type() == int'(PMAP_PACKET_COMPRESSED) &&
              first[f].meta.ctx_id == learned[f].meta.ctx_id,
              $sformatf("%s at %0d cycles from the timing-out visit left as type %0d context %0d, expected to hit",
                        name, offset, first[f].packet_type(), first[f].meta.ctx_id));
      else
        check(first[f].delivered && first[f].packet_type() == int'(PMAP_PACKET_IR) &&
              first[f].meta.ctx_id == learned[f].meta.ctx_id,
              $sformatf("%s at %0d cycles after the timing-out visit left as type %0d context %0d, expected to learn its location anew",
                        name, offset, first[f].packet_type(), first[f].meta.ctx_id));
      check(second[f].delivered && second[f].packet_type() == int'(PMAP_PACKET_COMPRESSED) &&
            second[f].meta.ctx_id == learned[f].meta.ctx_id,
            $sformatf("%s %0d cycles behind %s left as type %0d context %0d, expected to hit",
                      second[f].name(), distance, name, second[f].packet_type(),
                      second[f].meta.ctx_id));
      if (offset >= -3 && offset <= 3)
        covered[$sformatf("visit %0d cycles from a packet on port %0d", offset,
                          first[f].frame.port)] = 1;
      if (distance >= 1 && distance <= 3)
        covered[$sformatf("second packet %0d cycles behind", distance)] = 1;
    end
    for (int port = 0; port < PORTS; port++)
      for (int offset = -3; offset <= 3; offset++)
        check(covered.exists($sformatf("visit %0d cycles from a packet on port %0d", offset, port)),
              $sformatf("no packet on port %0d reached its lookup %0d cycles from its visit", port,
                        offset));
    for (int distance = 1; distance <= 3; distance++)
      check(covered.exists($sformatf("second packet %0d cycles behind", distance)),
            $sformatf("no second packet %0d cycles behind", distance));
    $display("INFO timeout race: %0d races, %0d relearned after the visit, %0d cases covered", sent,
             relearned, covered.size());
    wait_polling(enabled_cycle + 8 * longint'(POLL_INTERVAL));
  endtask

  // Two flows of profiles with timeouts of 1 and 3 epochs share their way 0 bucket. Each times
  // out at its own limit, and a third flow learns the location the first one left.
  task automatic test_two_timeouts();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    ctx_packet short_flow[$];
    ctx_packet long_flow[$];
    ctx_packet third;
    pmap_model_fields_pkg::key_word_t key;
    int short_id;
    int long_id;
    longint short_visit;
    longint long_visit;

    ctx_start("two_timeouts", frames);
    set_profile_timeouts('{PROFILE_EDGE, PROFILE_REPAIR}, '{EDGE_TIMEOUT, REPAIR_TIMEOUT});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 5, 3, 80 + rng.below(15), 4);
    split_flows(frames, flows);
    if (flows.size() != 3 ||
        pmap_model_fields_pkg::bucket_of(reuse_key(flows[0][0], PROFILE_EDGE), 0) !=
        pmap_model_fields_pkg::bucket_of(reuse_key(flows[1][0], PROFILE_REPAIR), 0)) begin
      fail("two_timeouts does not hold two flows of one way 0 bucket under the model's hash");
      return;
    end

    short_flow.push_back(ctx_send(flows[0][0], flows[0][0]));
    long_flow.push_back(ctx_send(flows[1][0], flows[1][0]));
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    short_id = int'(short_flow[0].meta.ctx_id);
    long_id = int'(long_flow[0].meta.ctx_id);
    check(short_id < int'(BUCKETS) && long_id >= int'(BUCKETS) && long_id < 2 * int'(BUCKETS),
          $sformatf("the flows of one bucket took contexts %0d and %0d, expected ways 0 and 1",
                    short_id, long_id));
    short_visit = timeout_visit(decision_of(short_flow[0]), context_position(short_id),
                                EDGE_TIMEOUT);
    long_visit = timeout_visit(decision_of(long_flow[0]), context_position(long_id),
                               REPAIR_TIMEOUT);

    // after the short timeout: a new key learns its location, the long entry still lives
    wait_polling(short_visit + 20 - longint'(LOOKUP_STAGE) - 40);
    send_timed(flows[2][0], 0, short_visit + 20 - longint'(LOOKUP_STAGE), third);
    drain(100000);
    check(third.delivered && third.packet_type() == int'(PMAP_PACKET_IR) &&
          int'(third.meta.ctx_id) == short_id,
          $sformatf("%s after the short timeout took context %0d as type %0d, expected an IR in %0d",
                    third.name(), third.meta.ctx_id, third.packet_type(), short_id));
    context_readout(long_id, key);
    check(key[31], "the entry of the long timeout is gone after the short timeout");
    short_flow.push_back(ctx_send(flows[0][1], flows[0][1]));
    drain(100000);
    check(short_flow[1].delivered && short_flow[1].packet_type() == int'(PMAP_PACKET_IR),
          $sformatf("%s after its timeout left as type %0d, expected an IR",
                    short_flow[1].name(), short_flow[1].packet_type()));

    // after the long timeout the entry has been cleared, and the flow learns again
    wait_polling(long_visit + 300);
    context_readout(long_id, key);
    check(!key[31], "the entry of the long timeout is still valid after its timing-out visit");
    long_flow.push_back(ctx_send(flows[1][1], flows[1][1]));
    drain(100000);
    check(long_flow[1].delivered && long_flow[1].packet_type() == int'(PMAP_PACKET_IR),
          $sformatf("%s after its timeout left as type %0d, expected an IR",
                    long_flow[1].name(), long_flow[1].packet_type()));
    $display("INFO two timeouts: free %0.4f and %0.4f sweeps after the touch, at timeouts of %0d and %0d",
             real'(short_visit - decision_of(short_flow[0])) / real'(SWEEP),
             real'(long_visit - decision_of(long_flow[0])) / real'(SWEEP), EDGE_TIMEOUT,
             REPAIR_TIMEOUT);
    check(short_visit - decision_of(short_flow[0]) <= longint'(EDGE_TIMEOUT + 1) * SWEEP &&
          long_visit - decision_of(long_flow[0]) >= longint'(REPAIR_TIMEOUT) * SWEEP,
          "the two timeouts do not follow their own limits");
  endtask

  // Flows of the edge carrier find their four locations full and learn stash entries 0 to 3.
  // Each times out in the pass of its expiry, at its stash position, and freed stash entries are
  // learned again from the lowest.
  task automatic test_stash_timeout();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_packet stash_flow[$];
    pmap_frame later[$][$];
    int expected[$];
    int descriptor;
    string line;
    longint visit[$];
    ctx_packet again[$];
    logic [31:0] value;

    ctx_start("stash_timeout", frames);
    set_profile_timeouts('{PROFILE_EDGE}, '{EDGE_TIMEOUT});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 5, 3, 80 + rng.below(15), 4);
    descriptor = $fopen({case_folder, "/stash_timeout_expect.txt"}, "r");
    if (descriptor == 0) begin
      fail("cannot read stash_timeout_expect.txt");
      return;
    end
    while ($fgets(line, descriptor) != 0) begin
      int index;
      int id;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", index, id) == 2) expected.push_back(id);
    end
    $fclose(descriptor);

    // blockers and the first packet of each stash flow; the next two are kept for later
    foreach (frames[i]) begin
      if (frames[i].carrier == CARRIER_EDGE && i > 0 && frames[i-1].carrier == CARRIER_EDGE &&
          rtp_ssrc(frames[i-1]) == rtp_ssrc(frames[i])) begin
        later[later.size()-1].push_back(frames[i]);
        continue;
      end
      packets.push_back(ctx_send(frames[i], frames[i]));
      packets[packets.size()-1].index = i;
      if (frames[i].carrier == CARRIER_EDGE) begin
        pmap_frame none[$];
        stash_flow.push_back(packets[packets.size()-1]);
        later.push_back(none);
      end
    end
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    foreach (packets[i])
      check(packets[i].delivered && i < expected.size() + 1 &&
            int'(packets[i].meta.ctx_id) == expected[packets[i].index],
            $sformatf("%s took context %0d, the case expects %0d", packets[i].name(),
                      packets[i].meta.ctx_id, expected[packets[i].index]));
    foreach (stash_flow[s]) begin
      check(int'(stash_flow[s].meta.ctx_id) == ((1 << (CTX_ID_W - 1)) | s),
            $sformatf("%s is not in stash entry %0d", stash_flow[s].name(), s));
      visit.push_back(timeout_visit(decision_of(stash_flow[s]),
                                    context_position(stash_flow[s].meta.ctx_id), EDGE_TIMEOUT));
      $display("INFO stash entry %0d at sweep position %0d: timing-out visit %0.4f sweeps after the touch",
               s, context_position(stash_flow[s].meta.ctx_id),
               real'(visit[s] - decision_of(stash_flow[s])) / real'(SWEEP));
      check(visit[s] - decision_of(stash_flow[s]) <= longint'(EDGE_TIMEOUT + 1) * SWEEP,
            $sformatf("stash entry %0d times out more than one sweep past its limit", s));
    end

    // every stash entry times out
    begin
      longint latest;
      latest = 0;
      foreach (visit[s]) if (visit[s] > latest) latest = visit[s];
      wait_polling(latest + 300);
    end
    for (int s = 0; s < int'(STASH_DEPTH) && s < 4; s++) begin
      pmap_model_fields_pkg::key_word_t key;
      context_readout((1 << (CTX_ID_W - 1)) | s, key);
      check(!key[31], $sformatf("stash entry %0d still valid after its timeout", s));
    end

    // freed stash entries are learned again from the lowest
    again.push_back(ctx_send(later[3][0], later[3][0]));
    drain(100000);
    again.push_back(ctx_send(later[1][0], later[1][0]));
    drain(100000);
    again.push_back(ctx_send(later[3][1], later[3][1]));
    drain(100000);
    foreach (again[i])
      check(again[i].delivered &&
            int'(again[i].meta.ctx_id) == ((1 << (CTX_ID_W - 1)) | (i == 1 ? 1 : 0)) &&
            again[i].packet_type() == int'(i < 2 ? PMAP_PACKET_IR : PMAP_PACKET_COMPRESSED),
            $sformatf("%s took context %0h as type %0d after the stash timed out",
                      again[i].name(), again[i].meta.ctx_id, again[i].packet_type()));
    read_port_counter(0, CNT_LEARN, value);
    $display("INFO stash timeout: %0d stash entries timed out, %0d learned again", stash_flow.size(),
             2);
  endtask

  // In the proof build the epoch wraps every 256 passes of 4 cycles. Voice flows with timeouts
  // of 2 and 100 epochs compete for five contexts through several wraps, idle for random spans
  // and once for exactly one wrap. Every packet is checked against the model, so no timed-out
  // entry may come back, and the timeout count is read throughout and exactly at the end.
  localparam int unsigned WRAP_EPOCHS = 1 << EPOCH_W;

  task automatic test_epoch_wrap();
    pmap_frame frames[$];
    ctx_packet packets[$];
    longint start;
    longint wraps;
    logic [31:0] value;
    int learned;
    int no_room;

    ctx_start("ctx_voice", frames);
    set_profile_timeouts('{PROFILE_VOICE, PROFILE_WIDE}, '{2, 100});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 5, 3, 85 + rng.below(10), 4);
    start = enabled_cycle;
    for (int i = 0; i < 240; i++) begin
      int gap;
      gap = rng.chance(85) ? int'(rng.below(24)) : int'(rng.below(1200));
      if (i == 120) gap = int'(WRAP_EPOCHS * TABLE_LOCATIONS);
      packets.push_back(ctx_send(clone_frame(frames[i], i % 2, frames[i].carrier, gap), frames[i]));
    end
    tx_enable = '{1'b1, 1'b1};
    while (!quiet() && !finished) wait_polling(enabled_cycle + 20 * longint'(POLL_INTERVAL));

    // the longer timeout runs out before the exact count
    wait_polling(enabled_cycle + 40 * longint'(POLL_INTERVAL));
    check_sweep();

    wraps = sweep_at(enabled_cycle) / (longint'(WRAP_EPOCHS) * SWEEP);
    check(wraps >= 2, $sformatf("the run passed %0d epoch wraps, expected at least two", wraps));
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
    check(value == model.global_counter[GCNT_TIMEOUTS] - 32'(model.timeouts_pending()) &&
          value != 0,
          $sformatf("GCNT_TIMEOUTS %0d at the end, the model counts %0d with %0d still to come",
                    value, model.global_counter[GCNT_TIMEOUTS], model.timeouts_pending()));
    learned = 0;
    no_room = 0;
    foreach (packets[i]) begin
      if (packets[i].delivered && packets[i].meta.reason == REASON_PASS_NO_ROOM) no_room++;
      if (packets[i].delivered && packets[i].packet_type() == int'(PMAP_PACKET_IR)) learned++;
    end
    $display("INFO epoch wrap: %0d enabled cycles, %0d epoch wraps, %0d timeouts, %0d IRs, %0d passed for no room",
             enabled_cycle - start, wraps, value, learned, no_room);
  endtask

  // The edge flows of timeout_queue time out within 32 positions of one pass, so their
  // invalidates overrun the queue of four while context readouts wait for maintenance slots and
  // the egress stalls. Every read of GCNT_TIMEOUTS and IRQ_STATUS is checked against the model at
  // the cycle it samples.
  localparam int unsigned QUEUE_FLOWS = 16;
  localparam int unsigned QUEUE_CERTAIN = 4;
  localparam longint QUEUE_LEAD = 400;
  localparam longint QUEUE_DRAIN = 600;
  localparam longint QUEUE_NEAR = 8;
  localparam int unsigned QUEUE_LIVE_GAP = 10;

  // a read of GCNT_TIMEOUTS, counted when it samples within QUEUE_NEAR cycles after a visit
  task automatic read_timeouts_near(longint visit[$], ref int near);
    logic [31:0] value;
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
    foreach (visit[i])
      if (axil_sample_enabled >= visit[i] && axil_sample_enabled - visit[i] <= QUEUE_NEAR) begin
        near++;
        break;
      end
  endtask

  task automatic test_timeout_queue();
    pmap_frame frames[$];
    ctx_packet timing_out[$];
    ctx_packet live[$];
    ctx_packet again;
    int expected[$];
    longint visit[$];
    longint first_visit;
    longint last_visit;
    longint middle_visit;
    logic [31:0] count_before;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] operation;
    pmap_model_fields_pkg::key_word_t key;
    int descriptor;
    string line;
    int live_id;
    int near;
    int readouts;
    bit cleared;

    ctx_start("timeout_queue", frames);
    set_profile_timeouts('{PROFILE_EDGE, PROFILE_VOICE}, '{EDGE_TIMEOUT, LONG_TIMEOUT});
    descriptor = $fopen({case_folder, "/timeout_queue_expect.txt"}, "r");
    if (descriptor == 0) begin
      fail("cannot read timeout_queue_expect.txt");
      return;
    end
    while ($fgets(line, descriptor) != 0) begin
      int index;
      int id;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", index, id) == 2) expected.push_back(id);
    end
    $fclose(descriptor);
    if (expected.size() != frames.size() || frames.size() <= QUEUE_FLOWS) begin
      fail($sformatf("timeout_queue holds %0d frames and %0d expectations", frames.size(),
                     expected.size()));
      return;
    end

    // learn half a pass away from the timing-out positions
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    while (sweep_at(enabled_cycle) % SWEEP != (longint'(expected[0]) + SWEEP / 2) % SWEEP &&
           !finished)
      @(posedge clk);
    for (int i = 0; i <= QUEUE_FLOWS; i++) begin
      ctx_packet packet;
      packet = ctx_send(frames[i], frames[i]);
      packet.index = i;
      if (i < QUEUE_FLOWS) timing_out.push_back(packet);
      else live.push_back(packet);
    end
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    live_id = expected[QUEUE_FLOWS];
    foreach (timing_out[i]) begin
      check(timing_out[i].delivered && timing_out[i].packet_type() == int'(PMAP_PACKET_IR) &&
            int'(timing_out[i].meta.ctx_id) == expected[i],
            $sformatf("%s learned context %0d as type %0d, the hashes give an IR in %0d",
                      timing_out[i].name(), timing_out[i].meta.ctx_id,
                      timing_out[i].packet_type(), expected[i]));
      visit.push_back(timeout_visit(decision_of(timing_out[i]), context_position(expected[i]),
                                    EDGE_TIMEOUT));
    end
    first_visit = visit[0];
    last_visit = visit[0];
    foreach (visit[i]) begin
      if (visit[i] < first_visit) first_visit = visit[i];
      if (visit[i] > last_visit) last_visit = visit[i];
    end
    middle_visit = visit[QUEUE_FLOWS/2];
    check(last_visit - first_visit < 64,
          $sformatf("the timing-out visits span %0d cycles", last_visit - first_visit));
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), count_before);
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_TIMEOUT_BIT);

    // IRQ_CTX_DONE is set here once, so the reads below need not time it against the readouts
    context_readout(live_id, key);

    // traffic, egress stalls and readouts around the visits
    wait_polling(first_visit - QUEUE_LEAD);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60, 6);
    for (int i = QUEUE_FLOWS + 1; i < frames.size(); i++) begin
      ctx_packet packet;
      packet = ctx_send(clone_frame(frames[i], i % 2, frames[i].carrier, QUEUE_LIVE_GAP),
                        frames[i]);
      packet.index = i;
      live.push_back(packet);
    end
    tx_enable = '{1'b1, 1'b1};
    near = 0;
    readouts = 0;
    cleared = 1'b0;
    while (enabled_cycle < last_visit + QUEUE_DRAIN && !finished) begin
      axil_write(REG_CTX_ID, 32'(live_id));
      axil_write(REG_CTX_CMD, CTX_OP_READOUT);
      readouts++;
      operation = '0;
      do begin
        read_timeouts_near(visit, near);
        axil_read(REG_IRQ_STATUS, status);
        if (!cleared && enabled_cycle >= middle_visit) begin
          axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_TIMEOUT_BIT);
          cleared = 1'b1;
        end

        // among the visits the count is read twice as often and the status waits
        if (enabled_cycle + QUEUE_NEAR >= first_visit && enabled_cycle <= last_visit + QUEUE_NEAR)
          read_timeouts_near(visit, near);
        else axil_read(REG_CTX_STATUS, operation);
      end while (!operation[CTX_STATUS_DONE_BIT] && !finished);
      if (model.operation_pending != 0) begin
        model.run_pending_operation();
        operations_unadmitted++;
      end
      model.operation_seen_done();
    end
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    drain(100000);
    $display("INFO timeout queue: visits from cycle %0d to %0d, %0d readouts, %0d counter reads within %0d cycles after a visit",
             first_visit, last_visit, readouts, near, QUEUE_NEAR);
    check(near >= 4, $sformatf("only %0d counter reads fell within %0d cycles after a visit", near,
                               QUEUE_NEAR));

    // each counted once, at its visit, the interrupt set again after the clear
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
    check(value == count_before + QUEUE_FLOWS,
          $sformatf("GCNT_TIMEOUTS went from %0d to %0d over %0d timeouts", count_before, value,
                    QUEUE_FLOWS));
    axil_read(REG_IRQ_STATUS, status);
    check(cleared && status[IRQ_TIMEOUT_BIT],
          "IRQ_TIMEOUT clear after the timeouts that followed its clear");

    // the first four invalidates found room, so their entries read zero by now
    for (int i = 0; i < QUEUE_FLOWS; i++) begin
      context_readout(expected[i], key);
      if (i < QUEUE_CERTAIN)
        check(key[31:0] == '0, $sformatf("context %0d reads %08h past its invalidate's bound",
                                          expected[i], key[31:0]));
    end

    // the invalidates sent again a pass later count nothing, and a free location is learned
    wait_polling(last_visit + SWEEP + QUEUE_DRAIN);
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
    check(value == count_before + QUEUE_FLOWS,
          $sformatf("GCNT_TIMEOUTS %0d a pass later, expected %0d", value,
                    count_before + QUEUE_FLOWS));
    again = ctx_send(frames[QUEUE_FLOWS-1], frames[QUEUE_FLOWS-1]);
    drain(100000);
    check(again.delivered && again.packet_type() == int'(PMAP_PACKET_IR) &&
          int'(again.meta.ctx_id) == expected[QUEUE_FLOWS-1],
          $sformatf("%s after its timeout took context %0d as type %0d, expected an IR in %0d",
                    again.name(), again.meta.ctx_id, again.packet_type(),
                    expected[QUEUE_FLOWS-1]));
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS), value);
    check(value == count_before + QUEUE_FLOWS,
          $sformatf("GCNT_TIMEOUTS %0d after a learn into a timed-out location", value));
    foreach (live[i])
      check(live[i].delivered && live[i].meta.mode == MODE_COMPRESS,
            $sformatf("%s of the live flow left with mode %s", live[i].name(),
                      live[i].meta.mode.name()));
  endtask
