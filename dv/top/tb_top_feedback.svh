  localparam int unsigned FB_STASH_BIT = CTX_ID_W - 1;
  localparam int unsigned FB_RESERVED_PERCENT = 12;
  localparam int unsigned FB_STALL_CYCLES = 3000;
  localparam int unsigned FB_OUT_HOLD_CYCLES = 6000;

  function automatic int unsigned stash_id(int unsigned slot);
    return (1 << FB_STASH_BIT) | slot;
  endfunction

  function automatic fb_kind_e random_kind(bit allow_reserved);
    if (allow_reserved && rng.chance(FB_RESERVED_PERCENT)) return FB_KIND_RESERVED;
    return fb_kind_e'(rng.below(3));
  endfunction

  function automatic fb_mode_e random_mode(bit allow_reserved);
    if (allow_reserved && rng.chance(FB_RESERVED_PERCENT)) return FB_MODE_RESERVED;
    return fb_mode_e'(rng.below(3));
  endfunction

  function automatic void queue_element(int unsigned id, bit allow_reserved = 1'b0);
    fb_queue.push_back(fb_element(id, random_kind(allow_reserved), random_mode(allow_reserved)));
  endfunction

  // The S0 cycle of an element, -1 where it is not known. A range of two cycles, one of them a
  // maintenance slot that an element never takes, also gives it.
  function automatic longint entry_cycle(fb_record_t record);
    if (!record.entered || record.earliest < 0) return -1;
    if (record.earliest == record.latest) return record.earliest;
    if (record.latest == record.earliest + 1 && fb_maintenance_residue[0] >= 0)
      foreach (fb_maintenance_residue[m]) begin
        if (modulo(record.earliest, SLOT_FRAME) == fb_maintenance_residue[m]) return record.latest;
        if (modulo(record.latest, SLOT_FRAME) == fb_maintenance_residue[m]) return record.earliest;
      end
    return -1;
  endfunction

  function automatic bit exact_entry(fb_record_t record);
    return entry_cycle(record) >= 0;
  endfunction

  // the two S0 residues without a header while both ports are loaded with headers alone
  function automatic void find_maintenance_residues(int first[PORTS], int last[PORTS]);
    bit taken[longint];
    int empty[int];
    longint from;
    longint to;
    int found;
    from = admitted[0][first[0]+50].admit_cycle;
    to = admitted[0][last[0]-50].admit_cycle;
    for (int p = 0; p < PORTS; p++)
      for (int i = first[p]; i <= last[p]; i++) taken[admitted[p][i].admit_cycle] = 1'b1;
    for (longint at = from; at < to; at++) if (!taken.exists(at)) empty[modulo(at, SLOT_FRAME)] = 1;
    check(empty.size() == 2, $sformatf("headers alone leave %0d residues empty, expected the two maintenance slots",
                                       empty.size()));
    found = 0;
    foreach (empty[r]) if (found < 2) fb_maintenance_residue[found++] = r;
  endfunction

  // a context ID whose location holds no valid word in the model
  function automatic int unsigned empty_id();
    int unsigned id;
    do id = rng.below(TABLE_LOCATIONS); while (model.key_table[id][pmap_model_fields_pkg::KEY_VALID]);
    return id;
  endfunction

  // a decompression key word for a CID on the decompressing carrier, placed by a control insert
  task automatic insert_decompression(int unsigned cid, output int unsigned id);
    pmap_model_fields_pkg::fields_t fields;
    op_key_t key;
    logic [31:0] result;
    logic [31:0] status;
    fields = '{default: '0};
    fields.kind = pmap_model_fields_pkg::KIND_RTP;
    key = pmap_model_fields_pkg::key_of(fields, MODE_DECOMPRESS, int'(PROFILE_VOICE),
                                        int'(CARRIER_DECOMPRESS), 15'(cid));
    context_operation(CTX_OP_INSERT, key, '0, result, status);
    check(result[0], $sformatf("decompression insert for CID %0d placed nothing (%08h)", cid,
                               result));
    id = int'(result[30:16]);
  endtask

  task automatic wait_enabled(longint target);
    while (enabled_cycle < target && !finished) @(posedge clk);
  endtask

  // Elements for every kind of location: live compression entries in the table and the stash, a
  // decompression entry, empty locations, stash indices past the stash, cid_high set and reserved
  // codes. A second round runs with packets of the same flows on both ports, whose outcomes the
  // model predicts as if no element had come.
  task automatic test_fb_locations();
    int unsigned live[$];
    int unsigned stash[$];
    int unsigned decompression[$];
    bit skip[int];
    fb_element_t element;
    op_key_t key;

    sets_load();
    program_context();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    sets_fill();
    fb_strict = 1'b1;
    foreach (sets_learn_location[i])
      if (sets_learn_location[i] >= int'(stash_id(0))) stash.push_back(sets_learn_location[i]);
      else live.push_back(sets_learn_location[i]);
    check(stash.size() == STASH_DEPTH && live.size() != 0,
          $sformatf("the fill learned %0d stash and %0d table entries", stash.size(), live.size()));
    for (int c = 0; c < 4; c++) begin
      int unsigned id;
      insert_decompression(100 + 37 * c, id);
      decompression.push_back(id);
    end

    // one element of each case, then a random mix
    foreach (stash[i]) queue_element(stash[i]);
    queue_element(live[0]);
    foreach (decompression[i]) queue_element(decompression[i]);
    queue_element(empty_id());
    queue_element(stash_id(STASH_DEPTH + rng.below(1000)));
    element = fb_element(live[1], FB_ACK, FB_MODE_O);
    element.cid_high = 1'b1;
    fb_queue.push_back(element);
    fb_queue.push_back(fb_element(live[2], FB_KIND_RESERVED, FB_MODE_R));
    fb_queue.push_back(fb_element(live[3], FB_NACK, FB_MODE_RESERVED));
    for (int i = 0; i < 400; i++) begin
      int unsigned choice;
      choice = rng.below(6);
      element = fb_element(choice == 0 ? live[rng.below(live.size())] :
                           choice == 1 ? stash[rng.below(stash.size())] :
                           choice == 2 ? decompression[rng.below(decompression.size())] :
                           choice == 3 ? empty_id() : choice == 4 ?
                           stash_id(STASH_DEPTH + rng.below((1 << FB_STASH_BIT) - STASH_DEPTH)) :
                           live[rng.below(live.size())], random_kind(1'b1), random_mode(1'b1));
      element.cid_high = choice == 5;
      fb_queue.push_back(element);
    end
    fb_interval = 0;
    feedback_settle();

    // the same mix beside packets of every filling flow on both ports
    for (int i = 0; i < 600; i++) begin
      int unsigned pick;
      pick = rng.below(3);
      queue_element(pick == 0 ? live[rng.below(live.size())] : pick == 1 ?
                    stash[rng.below(stash.size())] : empty_id(), 1'b1);
    end
    fb_interval = 1;
    sets_background(1, skip);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    feedback_scoreboard();

    // the expiry words of touched and untouched entries, and a packet of a stash flow, as the
    // model has them
    context_readout(live[0], key);
    context_readout(stash[0], key);
    context_readout(decompression[0], key);
  endtask

  // Elements for the contexts of two flows whose packets alternate between the ports, offered
  // all the time, so an element and a packet of one context meet in consecutive S0 cycles. The
  // first flow learns while elements for the location it will take are already waiting.
  task automatic test_fb_back_to_back();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    ctx_packet packets[$];
    op_key_t key;
    int location[WAYS];
    int index;
    int unsigned cid[$];
    int adjacent[PORTS];
    int before_learn;
    int after_learn;
    ctx_packet learner;
    logic [31:0] value;
    pmap_frame sizes[$];
    pmap_frame port0[$];
    pmap_frame port1[$];
    int first[PORTS];
    int last[PORTS];

    // the maintenance slots from both ports loaded with headers alone
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    for (int i = 0; i < 300; i++) begin
      port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
      port1.push_back(clone_frame(sizes[0], 1, CARRIER_PASS_PORT1, 0));
    end
    run_phase(port0, port1, first, last);
    find_maintenance_residues(first, last);

    ctx_start("ctx_both_ports", frames);
    fb_strict = 1'b1;
    split_flows(frames, flows);
    check(flows.size() >= 2, $sformatf("ctx_both_ports holds %0d flows", flows.size()));
    if (flows.size() < 2) return;

    // the second flow learns, then elements for the location the first flow will take are
    // offered around its first packet
    learner = ctx_send(flows[1][0], flows[1][0]);
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    cid.push_back(int'(learner.meta.ctx_id));
    if (!model.key_of_frame(flows[0][0], model.bank_active, key)) begin
      fail("the first flow looks up no compression key");
      return;
    end
    model.locations_of(key, location);
    index = model.free_location(location);
    cid.push_front(int'(pmap_context_model::context_id(index)));
    for (int i = 0; i < 40; i++) queue_element(cid[0]);
    fb_interval = 1;
    wait_cycles(30);
    learner = ctx_send(flows[0][0], flows[0][0]);
    drain(100000);
    feedback_settle();
    check(learner.delivered && learner.meta.ctx_id == ctx_id_t'(cid[0]),
          $sformatf("%s learned context %0h, the model expects %0h", learner.name(),
                    learner.meta.ctx_id, cid[0]));
    before_learn = 0;
    after_learn = 0;
    foreach (fb_records[i])
      if (fb_records[i].entered && fb_records[i].element.cid == ctx_id_t'(cid[0])) begin
        if (fb_records[i].latest < learner.admit_cycle) before_learn++;
        else if (fb_records[i].earliest > learner.admit_cycle) after_learn++;
      end
    check(before_learn != 0 && after_learn != 0,
          $sformatf("%0d elements before and %0d after the learning packet", before_learn,
                    after_learn));
    read_global_counter(GCNT_FB_IGNORE_NO_CTX, value);

    // both flows with elements for both contexts
    fb_interval = 0;
    foreach (frames[i]) begin
      if (frames[i] == flows[0][0] || frames[i] == flows[1][0]) continue;
      packets.push_back(ctx_send(clone_frame(frames[i], frames[i].port, frames[i].carrier, 0),
                                 frames[i]));
    end
    for (int i = 0; i < 4 * frames.size(); i++) queue_element(cid[rng.below(2)]);
    drain(400000);
    feedback_scoreboard();

    // an element next to a packet of its own context, by the packet's port
    adjacent = '{0, 0};
    foreach (fb_records[i]) begin
      if (!exact_entry(fb_records[i])) continue;
      foreach (packets[k])
        if (packets[k].entered && packets[k].delivered &&
            packets[k].meta.ctx_id == fb_records[i].element.cid &&
            (packets[k].admit_cycle == entry_cycle(fb_records[i]) - 1 ||
             packets[k].admit_cycle == entry_cycle(fb_records[i]) + 1))
          adjacent[packets[k].frame.port]++;
    end
    check(adjacent[0] != 0 && adjacent[1] != 0,
          $sformatf("elements in the S0 cycle next to a packet of their context: %0d on port 0, %0d on port 1",
                    adjacent[0], adjacent[1]));
    $display("INFO back to back: %0d elements before and %0d after the learning packet, %0d next to a port 0 packet and %0d next to a port 1 packet of their context",
             before_learn, after_learn, adjacent[0], adjacent[1]);
  endtask

  // Elements for a context around its timing-out visit. Port 0 sends headers that take every
  // other slot, so the elements fill the slots between them and each one's S0 cycle is known.
  // Each flow learns just before its own race, so no other entry times out meanwhile and sends
  // an invalidate.
  localparam int unsigned FB_RACES = 6;

  task automatic test_fb_timeout_race();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    pmap_frame sizes[$];
    int covered[int];
    logic [31:0] value;

    ctx_start("timeout_race", frames);
    load_case("passthrough_sizes", sizes);
    fb_strict = 1'b0;
    set_profile_timeouts('{PROFILE_EDGE}, '{EDGE_TIMEOUT});
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    split_flows(frames, flows);
    tx_enable = '{1'b1, 1'b1};
    for (int f = 0; f < int'(FB_RACES) && f < flows.size(); f++) begin
      ctx_packet learned;
      longint visit;
      int first;
      learned = ctx_send(flows[f][0], flows[f][0]);
      drain(100000);
      visit = timeout_visit(decision_of(learned), context_position(int'(learned.meta.ctx_id)),
                            longint'(EDGE_TIMEOUT));
      wait_enabled(visit - longint'(LOOKUP_STAGE) - 120);
      for (int k = 0; k < 120; k++)
        tx_queue[0].push_back(clone_frame(sizes[0], 0, CARRIER_GROWTH_64, 0));
      wait_enabled(visit - longint'(LOOKUP_STAGE) - 60);
      first = fb_records.size();
      for (int k = 0; k < 60; k++) queue_element(int'(learned.meta.ctx_id));
      drain(100000);
      feedback_settle();

      // the ignore count of each race against the model, and the offsets reached
      read_global_counter(GCNT_FB_IGNORE_NO_CTX, value);
      for (int r = first; r < fb_records.size(); r++) begin
        longint offset;
        if (!exact_entry(fb_records[r])) continue;
        offset = entry_cycle(fb_records[r]) + longint'(LOOKUP_STAGE) - visit;
        if (offset >= -2 && offset <= 2) covered[int'(offset)] = 1;
      end
    end
    for (int offset = -1; offset <= 1; offset++)
      check(covered.exists(offset),
            $sformatf("no element reached its lookup %0d cycles from the timing-out visit", offset));
    feedback_scoreboard();
    $display("INFO feedback timeout race: %0d races, offsets covered %0d", FB_RACES,
             covered.size());
  endtask

  // Egress stall on port 0 with headers in flight, so the pipeline is frozen and no element can
  // leave the input FIFO. Reserved elements among the offered ones are discarded at acceptance,
  // so tready falls once 16 others are held and rises again after the stall.
  task automatic test_fb_in_full();
    pmap_frame sizes[$];
    longint start;
    int held;
    int accepted_frozen;
    int reserved_frozen;
    int ready_low_frozen;
    int ready_high_full;
    int enabled_in_phase;
    longint first_enabled;
    longint ready_again;

    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    fb_strict = 1'b1;
    for (int i = 0; i < 80; i++)
      for (int p = 0; p < PORTS; p++)
        tx_queue[p].push_back(clone_frame(sizes[(53 * i + 17 * p) % sizes.size()], p,
                                          CARRIER_PASS_PORT0 + p, 0));
    tx_enable = '{1'b1, 1'b1};
    start = cycle;
    while (!(in_flight.size() >= 4 && egress_queue[0].size() != 0 &&
             egress_queue[0][0].out_beats > 0) && !finished) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("port 0 never had frames in flight and a frame mid-egress");
        return;
      end
    end
    sink_strict[0] = 1'b0;
    sink_stall[0] = FB_STALL_CYCLES;
    wait_cycles(100);

    // offer 20 elements and 4 reserved ones back to back while frozen
    fb_trace_on = 1'b1;
    fb_trace.delete();
    for (int i = 0; i < 24; i++)
      if (i % 6 == 3) fb_queue.push_back(fb_element(empty_id(), FB_KIND_RESERVED, FB_MODE_U));
      else queue_element(i % 2 == 0 ? empty_id() : stash_id(STASH_DEPTH + i));
    fb_interval = 0;
    while (sink_stall[0] > 100 && !finished) @(posedge clk);

    held = 0;
    accepted_frozen = 0;
    reserved_frozen = 0;
    ready_low_frozen = 0;
    ready_high_full = 0;
    enabled_in_phase = 0;
    foreach (fb_trace[i]) begin
      if (fb_trace[i].pipe_en) enabled_in_phase++;
      if (fb_trace[i].ready && held >= int'(FB_IN_DEPTH)) ready_high_full++;
      if (!fb_trace[i].ready && held < int'(FB_IN_DEPTH)) ready_low_frozen++;
      if (fb_trace[i].taken) begin
        accepted_frozen++;
        if (fb_trace[i].reserved) reserved_frozen++;
        else held++;
      end
    end
    check(enabled_in_phase == 0,
          $sformatf("the pipeline was enabled in %0d cycles of the frozen phase", enabled_in_phase));
    check(held == int'(FB_IN_DEPTH) && ready_high_full == 0 && ready_low_frozen == 0,
          $sformatf("frozen: %0d elements held, tready high in %0d cycles when full and low in %0d cycles before",
                    held, ready_high_full, ready_low_frozen));
    $display("INFO input FIFO frozen: %0d accepted (%0d reserved), %0d held, %0d elements still offered",
             accepted_frozen, reserved_frozen, held, fb_queue.size() + (fb_in_tvalid ? 1 : 0));

    // tready rises once the pipeline runs again
    fb_trace.delete();
    while (sink_stall[0] > 0 && !finished) @(posedge clk);
    first_enabled = -1;
    ready_again = -1;
    start = cycle;
    while (ready_again < 0 && cycle - start < 4000 && !finished) begin
      @(posedge clk);
      foreach (fb_trace[i]) begin
        if (first_enabled < 0 && fb_trace[i].pipe_en) first_enabled = fb_trace[i].cycle;
        if (ready_again < 0 && fb_trace[i].ready) ready_again = fb_trace[i].cycle;
      end
    end
    fb_trace_on = 1'b0;
    check(ready_again >= 0 && first_enabled >= 0 && ready_again >= first_enabled &&
          ready_again - first_enabled <= 64,
          $sformatf("s_fb_axis_tready rose %0d cycles after the pipeline ran again",
                    ready_again - first_enabled));
    $display("INFO input FIFO: tready high again %0d cycles after the first enabled cycle",
             ready_again - first_enabled);
    drain(200000);
    sink_strict[0] = 1'b1;
    feedback_scoreboard();
  endtask

  // m_fb_axis_tready low for thousands of cycles while packets are compressed, looped into port
  // 1 and decompressed, with elements flowing in
  task automatic test_fb_out_stall();
    pmap_frame frames[$];
    ctx_packet packets[$];
    longint start;
    longint low_cycles;
    longint taken_before;
    ctx_start("ctx_voice", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 80, 6);
    fb_strict = 1'b1;
    fb_out_tready <= 1'b0;
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    start = cycle;
    low_cycles = 0;
    fb_interval = 15;
    while (!quiet() && !finished) begin
      @(posedge clk);
      low_cycles++;
      if (fb_queue.size() == 0) begin
        ctx_packet recent;
        recent = ctx_order.size() != 0 ? ctx_order[rng.below(ctx_order.size())] : null;
        if (recent != null && recent.delivered && recent.meta.ctx_valid)
          queue_element(int'(recent.meta.ctx_id), 1'b1);
        else queue_element(empty_id(), 1'b1);
      end
      if (cycle - start > 2000000) begin
        fail("traffic did not end");
        return;
      end
    end
    while (low_cycles < FB_OUT_HOLD_CYCLES && !finished) begin
      @(posedge clk);
      low_cycles++;
    end
    drain(400000);
    feedback_settle();

    // the far end's loop, ready again, with a random delay and losses
    fb_loop_on = 1'b1;
    fb_loop_delay_min = 1;
    fb_loop_delay_max = 3000;
    fb_loop_drop_percent = 10;
    taken_before = fb_out_taken;
    fb_out_tready <= 1'b1;
    wait_cycles(500);
    check(longint'(fb_loop_sent + fb_loop_dropped) == fb_out_taken - taken_before &&
          model.feedback_output_held() == 0,
          $sformatf("the loop carried %0d and dropped %0d of %0d elements sent, %0d left",
                    fb_loop_sent, fb_loop_dropped, fb_out_taken - taken_before,
                    model.feedback_output_held()));
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());
    check(low_cycles >= FB_OUT_HOLD_CYCLES,
          $sformatf("m_fb_axis_tready low for only %0d cycles", low_cycles));
    $display("INFO m_fb_axis_tready low for %0d cycles", low_cycles);
    feedback_scoreboard();
  endtask

  // A reset with the input FIFO full and packets in flight, then a transfer presented from the
  // release of a second reset, which is taken in the first cycle after the internal reset ends
  // and waits for the post-reset clear
  task automatic test_fb_reset();
    pmap_frame sizes[$];
    logic [31:0] value;
    longint start;
    longint release_cycle;
    int waiting;
    fb_element_t element;

    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    for (int i = 0; i < 2000; i++)
      for (int p = 0; p < PORTS; p++)
        tx_queue[p].push_back(clone_frame(sizes[0], p, CARRIER_PASS_PORT0 + p, 0));
    for (int i = 0; i < 200; i++) queue_element(empty_id());
    fb_interval = 0;
    tx_enable = '{1'b1, 1'b1};
    start = cycle;
    while (!(fb_waiting.size() >= int'(FB_IN_DEPTH) && !fb_in_tready && in_flight.size() >= 8) &&
           !finished) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("the input FIFO never filled beside the packets");
        return;
      end
    end
    wait_cycles(int'(rng.below(40)));
    waiting = fb_waiting.size();
    $display("INFO reset with %0d elements accepted and not yet at S0, %0d headers in flight",
             waiting, in_flight.size());

    // the first reset, then nothing of the elements before it may count
    #0.3;
    rst_n = 1'b0;
    model.reset();
    clear_run_state();
    repeat (4) @(posedge clk);
    #0.6;
    rst_n = 1'b1;
    wait_init_done();
    wait_enabled(enabled_cycle + longint'((FB_IN_DEPTH + 2) * FB_SLOT_SPACING + PIPE_DEPTH));
    for (int i = 0; i < GLOBAL_COUNTERS; i++) begin
      read_global_counter(global_counter_e'(i), value);
      check(value == 0, $sformatf("global counter %0d reads %0d after reset", i, value));
    end
    axil_read(REG_IRQ_STATUS, value);

    // the second reset, with an element presented from its release on
    #0.3;
    rst_n = 1'b0;
    model.reset();
    clear_run_state();
    repeat (4) @(posedge clk);
    #0.6;
    element = fb_element(empty_id(), FB_NACK, FB_MODE_R);
    fb_in_tvalid = 1'b1;
    fb_in_tdata = FB_W'(element);
    fb_offered++;
    rst_n = 1'b1;
    release_cycle = cycle;
    while (fb_accepted == 0 && cycle - release_cycle < 100 && !finished) @(posedge clk);
    check(fb_accepted == 1 && fb_last_accept - release_cycle == 3,
          $sformatf("element presented at the reset release taken on edge %0d after it, expected 3",
                    fb_last_accept - release_cycle));
    read_global_counter(GCNT_FB_RX_NACK, value);
    read_global_counter(GCNT_FB_IGNORE_NO_CTX, value);
    axil_read(REG_STATUS, value);
    check(!value[STATUS_INIT_DONE_BIT], "the post-reset clear had ended before the counter reads");
    wait_init_done();

    // packets and elements after the reset
    program_defaults();
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < PORTS; p++)
        tx_queue[p].push_back(clone_frame(sizes[(29 * i + 7 * p) % sizes.size()], p,
                                          CARRIER_PASS_PORT0 + p, 0));
    for (int i = 0; i < 60; i++) queue_element(empty_id(), 1'b1);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    feedback_scoreboard();
  endtask

  // Element admission beside saturated traffic on both ports: headers only, then elements offered
  // at one in 32 cycles and back to back, then back to back with no packets
  typedef struct {
    string  label;
    longint cycles;
    int     packets[PORTS];
    int     elements;
    int     exact;
  } fb_rate_t;

  function automatic void rate_window(string label, int first[PORTS], int last[PORTS],
                                      output fb_rate_t rate);
    longint from;
    longint to;
    from = admitted[0][first[0]+50].admit_cycle;
    to = admitted[0][last[0]-50].admit_cycle;
    rate.label = label;
    rate.cycles = to - from;
    rate.elements = 0;
    rate.exact = 0;
    for (int p = 0; p < PORTS; p++) begin
      rate.packets[p] = 0;
      for (int i = first[p]; i <= last[p]; i++)
        if (admitted[p][i].admit_cycle >= from && admitted[p][i].admit_cycle < to) rate.packets[p]++;
    end
    foreach (fb_records[i])
      if (fb_records[i].entered && fb_records[i].earliest >= from && fb_records[i].earliest < to) begin
        rate.elements++;
        if (exact_entry(fb_records[i])) rate.exact++;
      end
  endfunction

  function automatic void rate_report(fb_rate_t rate);
    $display("INFO rate %s: %0d enabled cycles, per 64 cycles port 0 %.2f port 1 %.2f elements %.2f (%0d of %0d at a known cycle)",
             rate.label, rate.cycles, 64.0 * rate.packets[0] / rate.cycles,
             64.0 * rate.packets[1] / rate.cycles, 64.0 * rate.elements / rate.cycles, rate.exact,
             rate.elements);
  endfunction

  // with both ports loaded the elements take the two slots half a frame from the empty ones
  function automatic void check_feedback_slots(int first[PORTS], int last[PORTS]);
    bit packet_at[longint];
    bit element_at[longint];
    int empty_residue[int];
    int element_residue[int];
    longint from;
    longint to;
    from = admitted[0][first[0]+50].admit_cycle;
    to = admitted[0][last[0]-50].admit_cycle;
    for (int p = 0; p < PORTS; p++)
      for (int i = first[p]; i <= last[p]; i++) packet_at[admitted[p][i].admit_cycle] = 1'b1;
    foreach (fb_records[i]) if (exact_entry(fb_records[i])) element_at[entry_cycle(fb_records[i])] = 1'b1;
    for (longint at = from; at < to; at++) begin
      if (packet_at.exists(at)) continue;
      if (element_at.exists(at)) element_residue[modulo(at, SLOT_FRAME)] = 1;
      else empty_residue[modulo(at, SLOT_FRAME)] = 1;
    end
    check(empty_residue.size() == 2 && element_residue.size() == 2,
          $sformatf("cycles without a packet: %0d residues empty and %0d with an element, expected two each",
                    empty_residue.size(), element_residue.size()));
    foreach (empty_residue[r])
      check(element_residue.exists(modulo(longint'(r) + SLOT_FRAME / 2, SLOT_FRAME)),
            $sformatf("no element slot half a frame from the empty slot at residue %0d", r));
  endfunction

  // fresh frames for every phase, because a frame keeps the beat cycles of each time it is sent
  function automatic void loaded_frames(pmap_frame sizes[$], ref pmap_frame port0[$],
                                        ref pmap_frame port1[$]);
    port0.delete();
    port1.delete();
    for (int i = 0; i < 1500; i++) begin
      port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
      port1.push_back(clone_frame(sizes[0], 1, CARRIER_PASS_PORT1, 0));
    end
  endfunction

  task automatic test_fb_rate();
    pmap_frame sizes[$];
    pmap_frame port0[$];
    pmap_frame port1[$];
    int first[PORTS];
    int last[PORTS];
    fb_rate_t rate;
    longint start;
    int accepted;
    int ready_low;

    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    fb_strict = 1'b1;

    // headers alone
    loaded_frames(sizes, port0, port1);
    run_phase(port0, port1, first, last);
    rate_window("headers alone", first, last, rate);
    rate_report(rate);
    find_maintenance_residues(first, last);
    check(rate.elements == 0 && rate.packets[0] + rate.packets[1] >= 62 * rate.cycles / 64 - 2,
          $sformatf("headers alone: %0d and %0d in %0d cycles", rate.packets[0], rate.packets[1],
                    rate.cycles));

    // one element every 32 cycles: the FIFO never fills
    for (int i = 0; i < 120; i++) queue_element(rng.chance(50) ? empty_id() : stash_id(STASH_DEPTH));
    fb_interval = FB_SLOT_SPACING - 1;
    ready_low = int'(fb_ready_low);
    wait_cycles(40);
    loaded_frames(sizes, port0, port1);
    run_phase(port0, port1, first, last);
    rate_window("elements one in 32", first, last, rate);
    rate_report(rate);
    check(int'(fb_ready_low) == ready_low,
          $sformatf("s_fb_axis_tready low in %0d cycles at one element in 32", int'(fb_ready_low) - ready_low));
    for (int p = 0; p < PORTS; p++)
      check(64 * rate.packets[p] >= 30 * rate.cycles - 64,
            $sformatf("port %0d admitted %0d headers in %0d cycles at one element in 32", p,
                      rate.packets[p], rate.cycles));
    feedback_settle();

    // elements back to back: one slot in 32 for them, 30 of 64 for each port
    for (int i = 0; i < 400; i++) queue_element(empty_id());
    fb_interval = 0;
    wait_cycles(40);
    loaded_frames(sizes, port0, port1);
    run_phase(port0, port1, first, last);
    rate_window("elements back to back", first, last, rate);
    rate_report(rate);
    check(32 * rate.elements >= rate.cycles - 64 && 32 * rate.elements <= rate.cycles + 64,
          $sformatf("%0d elements entered in %0d cycles beside loaded ports, expected one in 32",
                    rate.elements, rate.cycles));
    for (int p = 0; p < PORTS; p++)
      check(64 * rate.packets[p] >= 30 * rate.cycles - 64,
            $sformatf("port %0d admitted %0d headers in %0d cycles beside waiting elements", p,
                      rate.packets[p], rate.cycles));
    check_feedback_slots(first, last);
    fb_queue.delete();
    feedback_settle();

    // elements alone, back to back
    accepted = fb_accepted;
    start = enabled_cycle;
    for (int i = 0; i < 1000; i++) queue_element(empty_id());
    while (fb_queue.size() != 0 && !finished) @(posedge clk);
    $display("INFO rate elements alone: %0d accepted in %0d enabled cycles, %.2f per 64",
             fb_accepted - accepted, enabled_cycle - start,
             64.0 * (fb_accepted - accepted) / (enabled_cycle - start));
    check(64 * (fb_accepted - accepted) >= 30 * (enabled_cycle - start),
          $sformatf("%0d elements accepted in %0d cycles with no packets", fb_accepted - accepted,
                    enabled_cycle - start));
    feedback_scoreboard();
  endtask
