  typedef pmap_model_fields_pkg::key_word_t op_key_t;

  localparam int unsigned CTX_STATUS_BUSY_BIT = 0;
  localparam int unsigned CTX_STATUS_ERROR_BIT = 2;
  localparam int unsigned PROFILE_TIMEOUT_WORD = 6;
  localparam int unsigned SETS_WAYS = 4;

  // the full-bucket case: fill section, one frame per target, further frames of every flow
  typedef struct {
    int line;
    int location[SETS_WAYS];
    int holder[SETS_WAYS];
  } sets_target_t;

  pmap_frame    sets_frames[$];
  int           sets_fill_end;
  int           sets_following;
  int           sets_flows;
  int           sets_learn_line[$];
  int           sets_learn_location[$];
  sets_target_t sets_targets[$];

  task automatic sets_load();
    int descriptor;
    string line;
    string kind;
    load_case("ctx_full_sets", sets_frames);
    descriptor = $fopen({case_folder, "/ctx_full_sets_expect.txt"}, "r");
    if (descriptor == 0) begin
      fail("cannot read ctx_full_sets_expect.txt");
      report_and_finish();
    end
    while ($fgets(line, descriptor) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "sections") begin
        void'($sscanf(line, "%s %d %d %d", kind, sets_fill_end, sets_following, sets_flows));
      end else if (kind == "learn") begin
        int at;
        int location;
        void'($sscanf(line, "%s %d %d", kind, at, location));
        sets_learn_line.push_back(at);
        sets_learn_location.push_back(location);
      end else if (kind == "target") begin
        sets_target_t target;
        void'($sscanf(line, "%s %d %d %d %d %d %d %d %d %d", kind, target.line,
                      target.location[0], target.location[1], target.location[2],
                      target.location[3], target.holder[0], target.holder[1], target.holder[2],
                      target.holder[3]));
        sets_targets.push_back(target);
      end
    end
    $fclose(descriptor);
    check(sets_learn_line.size() == sets_flows && sets_targets.size() >= 4 &&
          sets_following > sets_fill_end && sets_fill_end == sets_flows,
          $sformatf("ctx_full_sets_expect.txt: %0d flows, %0d learning lines, %0d targets",
                    sets_flows, sets_learn_line.size(), sets_targets.size()));
  endtask

  function automatic int sets_flow_of_line(int line);
    if (line >= sets_following) return (line - sets_following) % sets_flows;
    foreach (sets_learn_line[i]) if (sets_learn_line[i] == line) return i;
    return -1;
  endfunction

  // learning frames in case order on port 0, each against the location the generator expects
  task automatic sets_fill();
    int first;
    first = admitted[0].size();
    for (int line = 0; line < sets_fill_end; line++)
      tx_queue[0].push_back(clone_frame(sets_frames[line], 0, sets_frames[line].carrier, 0));
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    for (int i = 0; i < sets_flows; i++) begin
      pmap_flight flight;
      if (first + i >= admitted[0].size()) begin
        fail($sformatf("only %0d of %0d learning frames admitted", admitted[0].size() - first,
                       sets_flows));
        break;
      end
      flight = admitted[0][first+i];
      check(flight.chosen != null && flight.chosen.meta.ctx_valid &&
            int'(flight.chosen.meta.ctx_id) == sets_learn_location[i],
            $sformatf("%s learned context %0h, the generator expects %0h", flight.frame.name(),
                      flight.chosen == null ? 0 : flight.chosen.meta.ctx_id,
                      sets_learn_location[i]));
    end
  endtask

  // further frames of the filling flows, flow i on port i mod 2 or all on one port, leaving out
  // some flows
  function automatic void sets_background(int rounds, bit skip[int], int port = -1);
    for (int round = 0; round < rounds; round++)
      for (int line = sets_following; line < sets_frames.size(); line++) begin
        int flow;
        int to;
        flow = sets_flow_of_line(line);
        if (skip.exists(flow)) continue;
        to = port < 0 ? flow % 2 : port;
        tx_queue[to].push_back(clone_frame(sets_frames[line], to, sets_frames[line].carrier,
                                           rng.below(3)));
      end
  endfunction

  function automatic op_key_t frame_key(pmap_frame frame);
    op_key_t key;
    if (!model.key_of_frame(frame, model.bank_active, key))
      fail($sformatf("%s looks up no compression key", frame.name()));
    return key;
  endfunction

  task automatic write_profile_timeout(int unsigned profile, int unsigned timeout);
    axil_write(REG_PROFILE_BASE + AXIL_ADDR_W'(profile * PROFILE_STRIDE + 4 * PROFILE_TIMEOUT_WORD),
               32'(timeout));
  endtask

  task automatic read_global_counter(global_counter_e index, output logic [31:0] value);
    axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * int'(index)), value);
  endtask

  // One context operation through the control port. CTX_RESULT reads zero and CTX_STATUS busy
  // right after the command, because the earliest finish is at the operation's S19 cycle. The
  // result, the counters and the interrupt status are checked against the model once done.
  task automatic context_operation(int unsigned op, op_key_t key, ctx_id_t id,
                                   output logic [31:0] result, output logic [31:0] status);
    logic [1:0] resp;
    logic [31:0] value;
    if (op == CTX_OP_READOUT) axil_write(REG_CTX_ID, 32'(id));
    else
      for (int w = 0; w < int'(CTX_KEY_WORDS); w++)
        axil_write(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), key[32*w+:32]);
    axil_write(REG_CTX_CMD, 32'(op));
    axil_access(1'b0, CTX_RESULT_ADDRESS, '0, 4'h0, resp, value);
    check(resp == RESP_OKAY && value == '0,
          $sformatf("CTX_RESULT %08h (resp %02b) right after command %0d, expected zero", value,
                    resp, op));
    axil_access(1'b0, REG_CTX_STATUS, '0, 4'h0, resp, value);
    check(value[CTX_STATUS_BUSY_BIT] && !value[CTX_STATUS_DONE_BIT],
          $sformatf("CTX_STATUS %08h right after command %0d, expected busy", value, op));
    axil_access(1'b0, REG_STATUS, '0, 4'h0, resp, value);
    check(value[STATUS_CTX_BUSY_BIT], $sformatf("STATUS %08h without ctx_busy during command %0d",
                                                value, op));
    wait_context_operation();
    axil_read(REG_CTX_STATUS, status);
    check(!status[CTX_STATUS_BUSY_BIT] && status[CTX_STATUS_DONE_BIT],
          $sformatf("CTX_STATUS %08h after command %0d finished", status, op));
    axil_read(CTX_RESULT_ADDRESS, result);
    read_global_counter(GCNT_CTX_OPS, value);
    axil_read(REG_IRQ_STATUS, value);
  endtask

  function automatic bit result_is(logic [31:0] result, bit placed, bit present, int index);
    logic [31:0] want;
    want = '0;
    want[0] = placed;
    want[1] = present;
    if (placed) want[30:16] = pmap_context_model::context_id(index);
    return result == want;
  endfunction

  function automatic int index_of(ctx_id_t id);
    return id[CTX_ID_W-1] ? int'(TABLE_LOCATIONS) + int'(id[CTX_ID_W-2:0]) : int'(id);
  endfunction

  // the flight of the latest admitted copy of a frame
  function automatic pmap_flight last_flight_of(pmap_frame frame);
    for (int p = 0; p < PORTS; p++)
      for (int i = admitted[p].size() - 1; i >= 0; i--)
        if (admitted[p][i].frame == frame) return admitted[p][i];
    return null;
  endfunction

  task automatic send_and_wait(pmap_frame frame, output pmap_flight flight);
    tx_queue[frame.port].push_back(frame);
    tx_enable = '{1'b1, 1'b1};
    flight = null;
    for (int wait_count = 0; wait_count < 20000 && !finished; wait_count++) begin
      @(posedge clk);
      flight = last_flight_of(frame);
      if (flight != null && flight.chosen != null) break;
    end
    if (flight == null || flight.chosen == null) fail({frame.name(), " never released"});
  endtask

  // inserts, deletes and readouts through the control port under traffic on both ports
  task automatic test_ctx_ops();
    pmap_frame extra[$];
    pmap_frame fresh;
    pmap_frame edge_flow;
    pmap_flight flight;
    op_key_t key;
    op_key_t fresh_key;
    logic [31:0] result;
    logic [31:0] status;
    logic [31:0] value;
    logic [1:0] resp;
    int index;
    bit skip[int];

    sets_load();
    program_context();
    write_profile_timeout(PROFILE_EDGE, 0);
    commit_tables();
    axil_write(REG_IRQ_ENABLE, '1);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 8);
    sets_fill();

    // traffic on both ports from here on
    sets_background(4, skip);
    tx_enable = '{1'b1, 1'b1};
    wait_cycles(200);

    // insert with no room: a target's four locations and the stash are taken
    key = frame_key(sets_frames[sets_targets[0].line]);
    context_operation(CTX_OP_INSERT, key, '0, result, status);
    check(result == '0, $sformatf("insert with no room gave CTX_RESULT %08h", result));
    axil_read(REG_IRQ_STATUS, value);
    check(value[IRQ_NO_ROOM_BIT] && value[IRQ_CTX_DONE_BIT],
          $sformatf("IRQ_STATUS %02h after an insert with no room", value));
    axil_write(REG_IRQ_STATUS, (32'(1) << IRQ_NO_ROOM_BIT) | (32'(1) << IRQ_CTX_DONE_BIT));

    // insert of a new key, then its first packet hits it in the none state
    fresh = clone_frame(sets_frames[sets_targets[1].line], 1, CARRIER_REFRESH, 0);
    fresh_key = frame_key(fresh);
    context_operation(CTX_OP_INSERT, fresh_key, '0, result, status);
    check(result[1:0] == 2'b01, $sformatf("insert of a new key gave CTX_RESULT %08h", result));
    index = index_of(ctx_id_t'(result[30:16]));
    send_and_wait(fresh, flight);
    if (flight != null && flight.chosen != null)
      check(flight.chosen.meta.ctx_valid && flight.chosen.meta.ctx_id == ctx_id_t'(result[30:16]) &&
            !flight.chosen.learned,
            $sformatf("packet of the inserted key used context %0h (learned %0b), inserted at %0h",
                      flight.chosen.meta.ctx_id, flight.chosen.learned, result[30:16]));

    // insert of the present key rewrites it in place
    context_operation(CTX_OP_INSERT, fresh_key, '0, result, status);
    check(result_is(result, 1'b1, 1'b1, index),
          $sformatf("insert of a present key gave CTX_RESULT %08h", result));

    // readout of the key word and state, against the model and the inserted key
    context_operation(CTX_OP_READOUT, '0, pmap_context_model::context_id(index), result, status);
    check(result == '0 && !status[CTX_STATUS_ERROR_BIT],
          $sformatf("readout gave CTX_RESULT %08h, CTX_STATUS %08h", result, status));
    for (int w = 0; w < int'(CTX_KEY_WORDS); w++) begin
      axil_read(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), value);
      if (w == 0) check(value[31], $sformatf("readout key word 0 %08h without valid", value));
      else if (w <= 12)
        check(value == fresh_key[32*w+:32], $sformatf("readout key word %0d %08h, inserted %08h",
                                                      w, value, fresh_key[32*w+:32]));
    end
    for (int w = 0; w < int'(STATE_WORDS); w++)
      axil_read(REG_CTX_STATE_BASE + AXIL_ADDR_W'(4 * w), value);

    // delete of the present key, then its next packet learns again
    context_operation(CTX_OP_DELETE, fresh_key, '0, result, status);
    check(result_is(result, 1'b1, 1'b1, index),
          $sformatf("delete of a present key gave CTX_RESULT %08h", result));
    send_and_wait(clone_frame(fresh, 0, CARRIER_REFRESH, 0), flight);
    if (flight != null && flight.chosen != null)
      check(flight.chosen.learned, "packet after the delete of its key did not learn");

    // delete of a key that never had room
    key = frame_key(sets_frames[sets_targets[2].line]);
    context_operation(CTX_OP_DELETE, key, '0, result, status);
    check(result == '0, $sformatf("delete of an absent key gave CTX_RESULT %08h", result));

    // delete of a timed-out key: the profile of the edge carrier has a timeout of zero
    edge_flow = clone_frame(sets_frames[sets_targets[3].line], 0, CARRIER_EDGE, 0);
    send_and_wait(edge_flow, flight);
    if (flight != null && flight.chosen != null)
      check(flight.chosen.learned, "edge carrier packet did not learn");
    wait_cycles(3 * int'(TABLE_LOCATIONS));
    context_operation(CTX_OP_DELETE, frame_key(edge_flow), '0, result, status);
    check(result == '0, $sformatf("delete of a timed-out key gave CTX_RESULT %08h", result));
    read_global_counter(GCNT_TIMEOUTS, value);
    check(value == 32'd1, $sformatf("GCNT_TIMEOUTS %0d after one timeout", value));

    // a second command, key or ID write while busy gets SLVERR
    axil_write(REG_CTX_ID, 32'(pmap_context_model::context_id(index)));
    axil_write(REG_CTX_CMD, CTX_OP_READOUT);
    axil_access(1'b1, REG_CTX_CMD, 32'(CTX_OP_INSERT), 4'hF, resp, value);
    check(resp == RESP_SLVERR, $sformatf("second command while busy answered %02b", resp));
    axil_access(1'b1, REG_CTX_KEY_BASE, 32'h1234_5678, 4'hF, resp, value);
    check(resp == RESP_SLVERR, $sformatf("CTX_KEY write while busy answered %02b", resp));
    axil_access(1'b1, REG_CTX_ID, 32'h1, 4'hF, resp, value);
    check(resp == RESP_SLVERR, $sformatf("CTX_ID write while busy answered %02b", resp));
    wait_context_operation();
    axil_read(REG_CTX_ID, value);
    axil_read(CTX_RESULT_ADDRESS, value);
    for (int w = 1; w < int'(CTX_KEY_WORDS); w++)
      axil_read(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), value);

    // a readout past the stash sets the error bit and returns nothing
    context_operation(CTX_OP_READOUT, '0, ctx_id_t'((1 << (CTX_ID_W - 1)) | int'(STASH_DEPTH)),
                      result, status);
    check(status[CTX_STATUS_ERROR_BIT], $sformatf("CTX_STATUS %08h after a readout past the stash",
                                                  status));

    drain(400000);
    read_global_counter(GCNT_CTX_OPS, value);
    check(value == 32'd9, $sformatf("GCNT_CTX_OPS %0d after nine context operations", value));
  endtask

  // admissions in enabled-cycle order across both ports, from the given starts
  function automatic void merged_admissions(int first[PORTS], ref pmap_flight merged[$]);
    int at[PORTS];
    merged.delete();
    at = first;
    while (at[0] < admitted[0].size() || at[1] < admitted[1].size()) begin
      int p;
      if (at[0] >= admitted[0].size()) p = 1;
      else if (at[1] >= admitted[1].size()) p = 0;
      else p = admitted[0][at[0]].admit_cycle <= admitted[1][at[1]].admit_cycle ? 0 : 1;
      merged.push_back(admitted[p][at[p]]);
      at[p]++;
    end
  endfunction

  // the maintenance slot strictly between two S0 cycles, or -1 where there is none or several
  function automatic longint slot_between(longint earlier, longint later);
    longint found;
    found = -1;
    for (longint at = earlier + 1; at < later; at++)
      if (maintenance_slot(at, slot_base)) begin
        if (found >= 0) return -1;
        found = at;
      end
    return found;
  endfunction

  task automatic read_locations(int locations[$], string label);
    logic [31:0] result;
    logic [31:0] status;
    logic [31:0] value;
    foreach (locations[i]) begin
      context_operation(CTX_OP_READOUT, '0, pmap_context_model::context_id(locations[i]), result,
                        status);
      for (int w = 0; w < int'(CTX_KEY_WORDS); w++)
        axil_read(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), value);
      axil_read(REG_CTX_STATE_BASE, value);
    end
    $display("INFO full bucket: %0d locations read out %s", locations.size(), label);
  endtask

  // The slot frame phase is found from 64-byte frames without growth on port 0 alone, which take
  // every cycle but the maintenance slots. Each trial then writes a delete of a key holding one
  // of a target's locations and places the target's packet in the packet slot right before or
  // right after the maintenance slot the delete is expected to take, with traffic on the other
  // port. The delay from the command to its slot is learned from the trials, and the order that
  // happened is read from the skipped tag.
  task automatic test_full_bucket();
    pmap_frame sizes[$];
    pmap_frame calibration[$];
    pmap_frame none[$];
    int first[PORTS];
    int last[PORTS];
    int seen[2][2];
    int tight;
    longint delay_low;
    longint delay_high;
    longint lead;
    int stash_all[$];
    bit skip[int];
    int background[$];

    sets_load();
    program_context();
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    for (int i = 0; i < 300; i++)
      calibration.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
    run_phase(calibration, none, first, last);
    find_slot_frame(first[0] + 8, last[0] - 8);
    if (slot_base < 0) return;

    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 85 + rng.below(15), 4);
    sets_fill();
    for (int s = 0; s < int'(STASH_DEPTH); s++) stash_all.push_back(int'(TABLE_LOCATIONS) + s);
    read_locations(stash_all, "in the stash before the trials");

    foreach (sets_targets[k]) foreach (sets_targets[k].holder[w])
      skip[sets_flow_of_line(sets_targets[k].holder[w])] = 1'b1;
    for (int line = sets_following; line < sets_frames.size(); line++)
      if (!skip.exists(sets_flow_of_line(line))) background.push_back(line);
    seen = '{'{0, 0}, '{0, 0}};
    tight = 0;
    delay_low = 0;
    delay_high = 40;
    lead = 3;
    foreach (sets_targets[k]) begin
      sets_target_t target;
      pmap_frame victim;
      pmap_frame packet;
      pmap_flight flight;
      pmap_flight merged[$];
      int locations[$];
      int way;
      int op_index;
      bit packet_first;
      longint executed;
      longint slot;
      longint wanted;
      longint operation;
      int port;
      int start[PORTS];
      logic [31:0] result;

      target = sets_targets[k];
      way = int'(rng.below(SETS_WAYS));
      packet_first = k % 2 == 0;
      foreach (target.location[w]) locations.push_back(target.location[w]);
      read_locations(locations, $sformatf("for target %0d before", k));
      victim = sets_frames[target.holder[way]];

      // the delete, and the maintenance slot it should take
      for (int w = 0; w < int'(CTX_KEY_WORDS); w++)
        axil_write(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), frame_key(victim)[32*w+:32]);
      for (int p = 0; p < PORTS; p++) begin
        start[p] = admitted[p].size();
        for (int i = 0; i < 3; i++) begin
          int line;
          line = background[rng.below(background.size())];
          tx_queue[p].push_back(clone_frame(sets_frames[line], p, sets_frames[line].carrier, 0));
        end
      end
      tx_enable = '{1'b1, 1'b1};
      axil_write(REG_CTX_CMD, CTX_OP_DELETE);
      executed = enabled_cycle;
      slot = executed + (delay_low + delay_high) / 2;
      while (!maintenance_slot(slot, slot_base) || slot < enabled_cycle + lead + 3) slot++;

      // the target on the port owning the neighbouring packet slot, traffic on the other
      wanted = packet_first ? slot - 1 : slot + 1;
      port = slot_owner(wanted);
      for (int i = 0; i < 24; i++) begin
        int line;
        line = background[rng.below(background.size())];
        tx_queue[1-port].push_back(clone_frame(sets_frames[line], 1 - port,
                                               sets_frames[line].carrier, 0));
      end
      packet = clone_frame(sets_frames[target.line], port, sets_frames[target.line].carrier, 0);
      tx_enable = '{1'b1, 1'b1};
      while (enabled_cycle < wanted - lead && !finished) @(posedge clk);
      tx_queue[port].push_back(packet);
      wait_context_operation();
      drain(100000);

      // the order that happened, from the skipped tag
      flight = last_flight_of(packet);
      merged_admissions(start, merged);
      op_index = -1;
      for (int i = 1; i < merged.size(); i++)
        if (merged[i].tag == merged[i-1].tag + tag_t'(2)) begin
          op_index = i;
          break;
        end
      axil_read(CTX_RESULT_ADDRESS, result);
      check(result_is(result, 1'b1, 1'b1, target.location[way]),
            $sformatf("delete of the holder of target %0d way %0d gave CTX_RESULT %08h", k, way,
                      result));
      if (flight == null || flight.chosen == null) begin
        fail($sformatf("trial %0d: the target was not released", k));
      end else if (op_index < 0) begin
        $display("INFO full bucket: trial %0d had no packet on one side of the delete", k);
      end else begin
        bit ahead;
        longint previous;
        ahead = flight.admit_cycle < merged[op_index].admit_cycle;
        operation = slot_between(merged[op_index-1].admit_cycle, merged[op_index].admit_cycle);
        if (operation >= 0) begin
          previous = operation - 1;
          while (!maintenance_slot(previous, slot_base)) previous--;
          if (operation - executed < delay_high) delay_high = operation - executed;
          if (previous - executed + 1 > delay_low) delay_low = previous - executed + 1;
          if (delay_low > delay_high) delay_low = delay_high;
        end
        lead = lead + flight.admit_cycle - wanted;
        if (lead < 2) lead = 2;
        if (lead > 8) lead = 8;
        if (operation >= 0 &&
            (flight.admit_cycle == operation - 1 || flight.admit_cycle == operation + 1)) begin
          seen[modulo(operation - longint'(slot_base), SLOT_FRAME) == 0 ? 0 : 1][ahead]++;
          tight++;
        end
        $display("INFO full bucket: trial %0d target at S0 %0d (aimed %0d), delete at %0d, %s first, %s",
                 k, flight.admit_cycle, wanted, operation, ahead ? "packet" : "delete",
                 flight.chosen.meta.reason.name());
        if (ahead)
          check(flight.chosen.meta.reason == REASON_PASS_NO_ROOM,
                $sformatf("target %0d ahead of the delete left with %s", k,
                          flight.chosen.meta.reason.name()));
        else
          check(flight.chosen.meta.ctx_valid &&
                int'(flight.chosen.meta.ctx_id) == target.location[way],
                $sformatf("target %0d behind the delete used context %0h, the freed location is %0h",
                          k, flight.chosen.meta.ctx_id, target.location[way]));
      end
      read_locations(locations, $sformatf("for target %0d after", k));
    end
    read_locations(stash_all, "in the stash after the trials");
    $display("INFO full bucket: %0d trials in adjacent slots; count %0d: packet first %0d, delete first %0d; count %0d: packet first %0d, delete first %0d",
             tight, MAINT_SLOT_EVEN, seen[0][1], seen[0][0], MAINT_SLOT_ODD, seen[1][1],
             seen[1][0]);
    check(seen[0][1] + seen[1][1] > 0 && seen[0][0] + seen[1][0] > 0,
          "the target and the delete did not meet in adjacent slots in both orders");
  endtask

  localparam int unsigned RACE_READOUTS = 24;
  localparam int unsigned RACE_GAP_PERCENT = 25;

  // Readouts of one context while its flow alternates between the ports back to back. Each
  // readout must return the state the model holds after the packets admitted before it, and the
  // highest sequence number of its current block must come from a packet admitted before it.
  task automatic test_readout_race();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_flight merged[$];
    pmap_flight flight;
    int first[PORTS];
    int done_readouts;
    int around;
    ctx_id_t id;
    logic [31:0] flow;
    logic [15:0] highest[$];
    logic [31:0] result;
    logic [31:0] status;
    logic [31:0] value;
    int readout;

    ctx_start("ctx_race", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 75 + rng.below(25), 4);

    // Saturated ports leave both neighbours of a maintenance slot to the one port that owns them.
    // Gaps of 3 to 5 cycles, longer than a waiting frame absorbs, make a port lend its own slot
    // now and then.
    foreach (frames[i])
      frames[i].gap = i >= 2 && rng.chance(RACE_GAP_PERCENT) ? 3 + rng.below(3) : 0;
    for (int p = 0; p < PORTS; p++) first[p] = admitted[p].size();
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};

    // the context of the first flow, once its first packet is released
    flight = null;
    while (!finished && flight == null) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++)
        if (admitted[p].size() > first[p] && admitted[p][first[p]].chosen != null)
          flight = admitted[p][first[p]];
    end
    id = flight.chosen.meta.ctx_id;
    flow = rtp_ssrc(flight.frame);

    done_readouts = 0;
    while (done_readouts < RACE_READOUTS && !finished &&
           (tx_queue[0].size() > 8 || tx_queue[1].size() > 8)) begin
      wait_cycles(int'(rng.below(12)));
      context_operation(CTX_OP_READOUT, '0, id, result, status);
      axil_read(REG_CTX_KEY_BASE, value);
      for (int w = 0; w < int'(STATE_WORDS); w++) begin
        axil_read(REG_CTX_STATE_BASE + AXIL_ADDR_W'(4 * w), value);
        if (w == 2) highest.push_back(value[31:16]);
      end
      done_readouts++;
    end
    drain(200000);

    // each skipped tag is one readout, in order
    merged_admissions(first, merged);
    readout = 0;
    around = 0;
    for (int i = 1; i < merged.size() && readout < highest.size(); i++) begin
      bit found;
      if (merged[i].tag == merged[i-1].tag + tag_t'(1)) continue;
      check(merged[i].tag == merged[i-1].tag + tag_t'(2),
            $sformatf("tags %0d and %0d of adjacent packets skip more than one readout",
                      merged[i-1].tag, merged[i].tag));
      found = 1'b0;
      for (int j = i - 1; j >= 0; j--)
        if (rtp_ssrc(merged[j].frame) == flow && rtp_sequence(merged[j].frame) == highest[readout])
          found = 1'b1;
      check(found, $sformatf("readout %0d: highest SN %04h is not that of a packet admitted before it",
                             readout, highest[readout]));
      if (merged[i].admit_cycle == merged[i-1].admit_cycle + 2 &&
          merged[i].frame.port != merged[i-1].frame.port &&
          rtp_ssrc(merged[i].frame) == flow && rtp_ssrc(merged[i-1].frame) == flow)
        around++;
      readout++;
    end
    $display("INFO readout race: %0d readouts among the packets, %0d with packets of the context from both ports in the cycles right before and after",
             readout, around);
    check(readout >= RACE_READOUTS / 2, $sformatf("only %0d readouts fell among the packets",
                                                  readout));
    check(around > 0, "no readout had packets of its context from both ports right around it");
  endtask

  localparam int unsigned CARRIER_TIGHT = 25;
  localparam int unsigned CLASS_TIGHT = 12;
  localparam int unsigned SHORT_PACKET_LIMIT = 100;
  localparam int unsigned CLEAR_ROUNDS = 8;
  localparam int unsigned IRQ_ROUNDS = 6;
  localparam int unsigned CLEAR_BURST = 60;

  // enabled cycle of a packet's count: admission for CNT_RX_PACKETS, release for the others
  function automatic longint count_cycle(pmap_flight flight, bit sent_only);
    return sent_only ? flight.release_cycle : flight.admit_cycle;
  endfunction

  // packets of a port counted from an enabled cycle on, admitted or sent
  function automatic int releases_from(int port, int first, longint from, bit sent_only);
    int count;
    count = 0;
    for (int i = first; i < admitted[port].size(); i++) begin
      if (count_cycle(admitted[port][i], sent_only) < from) continue;
      if (sent_only && admitted[port][i].chosen != null && admitted[port][i].chosen.drop) continue;
      count++;
    end
    return count;
  endfunction

  function automatic longint last_drop_release(int first[PORTS]);
    longint last;
    last = -1;
    for (int p = 0; p < PORTS; p++)
      for (int i = first[p]; i < admitted[p].size(); i++)
        if (admitted[p][i].chosen != null && admitted[p][i].chosen.drop &&
            admitted[p][i].release_cycle > last)
          last = admitted[p][i].release_cycle;
    return last;
  endfunction

  // A clear written while 64-byte frames stream on both ports keeps every packet counted from
  // the cycle before it executes, because that packet's count lands in the clear's own cycle.
  // CNT_RX_PACKETS counts at admission (S0), CNT_TX_PACKETS at release (S48).
  task automatic counter_clear_race(pmap_frame pool[$], int round, ref int together);
    int first[PORTS];
    int port;
    bit sent_only;
    port_counter_e counter;
    logic [AXIL_ADDR_W-1:0] address;
    logic [1:0] resp;
    logic [31:0] value;
    longint executed;
    int expected;
    port = round % 2;
    sent_only = round % 4 >= 2;
    counter = sent_only ? CNT_TX_PACKETS : CNT_RX_PACKETS;
    address = REG_PORT_COUNTER_BASE + AXIL_ADDR_W'(port * PORT_COUNTER_STRIDE + 4 * int'(counter));
    for (int p = 0; p < PORTS; p++) begin
      first[p] = admitted[p].size();
      for (int i = 0; i < int'(CLEAR_BURST); i++)
        tx_queue[p].push_back(clone_frame(pool[rng.below(pool.size())], p, CARRIER_PASS_PORT0 + p,
                                          0));
    end
    tx_enable = '{1'b1, 1'b1};
    wait_cycles(40 + int'(rng.below(40)));
    axil_access(1'b1, address, '0, 4'hF, resp, value);
    executed = axil_execute_enabled;
    drain(100000);
    expected = releases_from(port, first[port], executed - 1, sent_only);
    for (int i = first[port]; i < admitted[port].size(); i++)
      if (count_cycle(admitted[port][i], sent_only) == executed - 1 &&
          !(sent_only && admitted[port][i].chosen.drop))
        together++;
    axil_access(1'b0, address, '0, 4'h0, resp, value);
    check(value == 32'(expected),
          $sformatf("port %0d %s %0d after a clear executed in enabled cycle %0d, expected %0d",
                    port, counter.name(), value, executed, expected));
    model.port_counter[port][counter] = 32'(expected);
  endtask

  // An interrupt clear written as the last of a run of drops is counted keeps the bit set.
  task automatic irq_clear_race(pmap_frame drops[$], ref longint delay, ref int together);
    int first[PORTS];
    pmap_flight last;
    longint target;
    longint executed;
    logic [1:0] resp;
    logic [31:0] value;
    bit expected;
    for (int p = 0; p < PORTS; p++) first[p] = admitted[p].size();
    foreach (drops[i]) tx_queue[0].push_back(clone_frame(drops[i], 0, drops[i].carrier, 0));
    tx_enable = '{1'b1, 1'b1};
    while (admitted[0].size() < first[0] + drops.size() && !finished) @(posedge clk);
    last = admitted[0][admitted[0].size()-1];
    target = last.admit_cycle + longint'(PIPE_DEPTH);
    while (enabled_cycle < target - delay && !finished) @(posedge clk);
    axil_access(1'b1, REG_IRQ_STATUS, 32'(1) << IRQ_DROP_BIT, 4'hF, resp, value);
    executed = axil_execute_enabled;
    delay = delay + (executed - 1 - target);
    drain(100000);
    expected = last_drop_release(first) >= executed - 1;
    if (last_drop_release(first) == executed - 1) together++;
    axil_access(1'b0, REG_IRQ_STATUS, '0, 4'h0, resp, value);
    check(value[IRQ_DROP_BIT] == expected,
          $sformatf("IRQ_STATUS.drop %0b after a clear executed in enabled cycle %0d, last drop at %0d",
                    value[IRQ_DROP_BIT], executed, last_drop_release(first)));
    model.irq_status[IRQ_DROP_BIT] = expected;
  endtask

  // irq follows IRQ_STATUS and IRQ_ENABLE one cycle after they change
  task automatic irq_pin_timing(pmap_frame drops[$]);
    pmap_flight flight;
    longint executed;
    axil_write(REG_IRQ_ENABLE, '0);
    axil_write(REG_IRQ_STATUS, '1);
    wait_cycles(4);
    check(irq == 1'b0, "irq high with IRQ_ENABLE clear");
    axil_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROP_BIT);
    wait_cycles(4);
    check(irq == 1'b0, "irq high with the enabled bit clear");
    irq_rise_cycle = -1;
    send_and_wait(clone_frame(drops[0], 0, drops[0].carrier, 0), flight);
    wait_cycles(8);
    if (flight != null)
      check(irq_rise_cycle == flight.release_cycle + 3,
            $sformatf("irq rose in enabled cycle %0d after a drop at S48 in %0d, expected %0d",
                      irq_rise_cycle, flight.release_cycle, flight.release_cycle + 3));
    axil_write(REG_IRQ_ENABLE, '0);
    executed = axil_execute_enabled;
    wait_cycles(4);
    check(irq_fall_cycle == executed + 2,
          $sformatf("irq fell in %0d after IRQ_ENABLE was cleared in %0d", irq_fall_cycle,
                    executed));
    axil_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROP_BIT);
    executed = axil_execute_enabled;
    wait_cycles(4);
    check(irq_rise_cycle == executed + 2,
          $sformatf("irq rose in %0d after IRQ_ENABLE was set in %0d", irq_rise_cycle, executed));
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROP_BIT);
    executed = axil_execute_enabled;
    wait_cycles(4);
    check(irq_fall_cycle == executed + 2,
          $sformatf("irq fell in %0d after its status bit was cleared in %0d", irq_fall_cycle,
                    executed));
  endtask

  // the sum rules of the counters section, on each port
  task automatic check_sum_rules();
    logic [31:0] count[PORT_COUNTERS];
    for (int p = 0; p < PORTS; p++) begin
      longint drops;
      for (int i = 0; i < int'(PORT_COUNTERS); i++)
        axil_read(REG_PORT_COUNTER_BASE + AXIL_ADDR_W'(p * PORT_COUNTER_STRIDE + 4 * i), count[i]);
      drops = 0;
      for (int i = int'(CNT_DROP_PARSE); i <= int'(CNT_DROP_CRC); i++) drops += longint'(count[i]);
      check(longint'(count[CNT_RX_PACKETS]) == longint'(count[CNT_TX_PACKETS]) + drops,
            $sformatf("port %0d: %0d received, %0d sent and %0d dropped", p,
                      count[CNT_RX_PACKETS], count[CNT_TX_PACKETS], drops));
      check(count[CNT_TX_PACKETS] == count[CNT_TX_PASS] + count[CNT_TX_COMPRESS] +
            count[CNT_TX_DECOMPRESS], $sformatf("port %0d: %0d sent, %0d + %0d + %0d by mode", p,
            count[CNT_TX_PACKETS], count[CNT_TX_PASS], count[CNT_TX_COMPRESS],
            count[CNT_TX_DECOMPRESS]));
      check(count[CNT_TX_PASS] == count[CNT_PASS_NO_ROOM] + count[CNT_PASS_GROWTH] +
            count[CNT_PASS_PROFILE] + count[CNT_PASS_CONFIG] + count[CNT_PASS_EXTENSION],
            $sformatf("port %0d: %0d passes against the five pass counters", p,
                      count[CNT_TX_PASS]));
      $display("INFO counters port %0d: received %0d, sent %0d (pass %0d compress %0d decompress %0d), dropped %0d, learned %0d",
               p, count[CNT_RX_PACKETS], count[CNT_TX_PACKETS], count[CNT_TX_PASS],
               count[CNT_TX_COMPRESS], count[CNT_TX_DECOMPRESS], drops, count[CNT_LEARN]);
    end
  endtask

  // Mixed traffic that reaches every reason and counter it can, checked against the model by the
  // final counter check; then the sum rules, clears against events and the irq pin. The first
  // phase stays on port 0 because the decompression error test counts port 1 exactly.
  task automatic test_counters();
    pmap_frame voice[$];
    pmap_frame errors_case[$];
    pmap_frame sizes[$];
    pmap_frame pool[$];
    pmap_frame drops[$];
    class_key_t key;
    class_key_t mask;
    logic [31:0] result;
    logic [31:0] status;
    longint delay;
    int together;
    int nonzero;
    int long_frames;
    bit skip[int];

    // a voice carrier without growth, and a profile that takes short packets only
    sets_load();
    program_context();
    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_TIGHT);
    mask.carrier = '1;
    key.protocol = 8'd17;
    mask.protocol = '1;
    mask.ip_version6 = 1'b1;
    write_class_entry(CLASS_TIGHT, key, mask, 1'b1, MODE_COMPRESS, PROFILE_VOICE);
    write_carrier(CARRIER_TIGHT, carrier_word(1'b1, MODE_COMPRESS, PROFILE_VOICE,
                                              PARSE_START_STRICT, 0));
    axil_write(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_REPAIR * PROFILE_STRIDE + 12),
               32'd64 | (32'(SHORT_PACKET_LIMIT) << 16));
    write_profile_timeout(PROFILE_EDGE, 0);
    commit_tables();

    // learning into full buckets, growth, length, a timeout and context operations on port 0
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 8);
    sets_fill();
    foreach (sets_targets[k])
      tx_queue[0].push_back(clone_frame(sets_frames[sets_targets[k].line], 0, CARRIER_COMPRESS, 0));
    load_case("ctx_voice", voice);
    long_frames = 0;
    foreach (voice[i])
      if (voice[i].data.size() > int'(SHORT_PACKET_LIMIT) && long_frames < 6) begin
        tx_queue[0].push_back(clone_frame(voice[i], 0, CARRIER_REPAIR, 0));
        long_frames++;
      end
    for (int i = 0; i < 6; i++)
      tx_queue[0].push_back(clone_frame(sets_frames[sets_following + i], 0, CARRIER_TIGHT, 0));
    tx_queue[0].push_back(clone_frame(sets_frames[sets_following + 7], 0, CARRIER_EDGE, 0));
    sets_background(1, skip, 0);
    tx_enable = '{1'b1, 1'b1};
    context_operation(CTX_OP_INSERT, frame_key(sets_frames[sets_targets[0].line]), '0, result,
                      status);
    context_operation(CTX_OP_DELETE, frame_key(sets_frames[sets_learn_line[5]]), '0, result,
                      status);
    context_operation(CTX_OP_READOUT, '0, ctx_id_t'(sets_learn_location[9]), result, status);
    drain(400000);

    // decompression errors and repairs through the loopback, then parse errors and truncation
    test_ctx_decomp_errors();
    test_ctx_repair_last();
    test_parse_error();
    wait_cycles(3 * int'(TABLE_LOCATIONS));
    check_counters();

    // the sum rules, and every counter that this traffic cannot leave at zero
    check_sum_rules();
    nonzero = 0;
    for (int p = 0; p < PORTS; p++)
      foreach (model.port_counter[p][i]) if (model.port_counter[p][i] != 0) nonzero++;
    foreach (model.global_counter[i]) if (model.global_counter[i] != 0) nonzero++;
    $display("INFO counters: %0d counters nonzero, IRQ_STATUS %02h", nonzero, model.irq_status);
    for (int i = int'(CNT_RX_PACKETS); i <= int'(CNT_LEARN); i++)
      if (i != int'(CNT_REPAIR_WRAP) && i != int'(CNT_REPAIR_PREV) &&
          i != int'(CNT_DROP_CTX_STATE) && i != int'(CNT_LENGTH_MISMATCH))
        check(model.port_counter[0][i] + model.port_counter[1][i] != 0,
              $sformatf("the traffic left counter %0d at zero on both ports", i));
    for (int i = 0; i <= int'(GCNT_COMMITS); i++)
      check(model.global_counter[i] != 0, $sformatf("global counter %0d left at zero", i));

    // clears against events, with both sinks always ready so enabled cycles are clock cycles
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    load_case("passthrough_sizes", sizes);
    for (int i = 0; i < 20; i++) pool.push_back(frame_of_size(sizes, MIN_FRAME_BYTES, i % 2));
    together = 0;
    for (int round = 0; round < int'(CLEAR_ROUNDS); round++) counter_clear_race(pool, round, together);
    $display("INFO counters: %0d of %0d clears met a count in their own cycle", together,
             CLEAR_ROUNDS);
    check(together > 0, "no counter clear met a count in its own cycle");

    load_case("parse_errors", errors_case);
    foreach (errors_case[i])
      if (errors_case[i].data.size() <= 128 && case_carrier_parses(errors_case[i].carrier) &&
          drops.size() < 12)
        drops.push_back(errors_case[i]);
    delay = 3;
    together = 0;
    for (int round = 0; round < int'(IRQ_ROUNDS); round++) irq_clear_race(drops, delay, together);
    $display("INFO counters: %0d of %0d interrupt clears met a drop in their own cycle", together,
             IRQ_ROUNDS);
    check(together > 0, "no interrupt clear met a new event of its bit in its own cycle");
    irq_pin_timing(drops);
  endtask

  localparam int unsigned FILL_BATCH = 1024;
  localparam int unsigned FILL_TABLES = 200;
  localparam int unsigned RTP_SSRC_OFFSET = 36;

  // a new voice flow from a template frame: addresses, ports and SSRC replaced, IP checksum
  // rebuilt and the UDP checksum left out
  function automatic pmap_frame fill_frame(pmap_frame template, int port, int index);
    pmap_frame frame;
    byte unsigned data[];
    byte unsigned ip[$];
    logic [15:0] sum;
    data = template.data;
    for (int i = 12; i < 20; i++) data[i] = 8'(rng.next());
    data[12] = 8'd10;
    data[16] = 8'd172;
    {data[20], data[21]} = 16'h4000 + 16'(rng.below(16'h2000));
    {data[22], data[23]} = 16'h4000 + 16'(rng.below(16'h2000));
    {data[26], data[27]} = 16'h0;
    for (int i = 0; i < 4; i++) data[RTP_SSRC_OFFSET+i] = 8'(rng.next());
    {data[10], data[11]} = 16'h0;
    for (int i = 0; i < 20; i++) ip.push_back(data[i]);
    sum = pmap_model_fields_pkg::ipv4_checksum(ip);
    {data[10], data[11]} = sum;
    frame = new(port, template.carrier, port[0], 0, data, "fill", -1);
    frame.case_index = -1;
    return frame;
  endfunction

  // fill at the first learning failure of tables with random, independent way choices
  function automatic void fill_monte_carlo(output real mean, output real deviation);
    pmap_random draw;
    real fills[$];
    real total;
    draw = new(longint'(seed) * 7919 + 101);
    total = 0.0;
    for (int t = 0; t < int'(FILL_TABLES); t++) begin
      bit taken[int];
      int stash;
      int used;
      taken.delete();
      stash = 0;
      used = 0;
      forever begin
        int location;
        location = -1;
        for (int w = 0; w < int'(WAYS) && location < 0; w++) begin
          int candidate;
          candidate = w * int'(BUCKETS) + int'(draw.below(BUCKETS));
          if (!taken.exists(candidate)) location = candidate;
        end
        if (location >= 0) taken[location] = 1'b1;
        else if (stash < int'(STASH_DEPTH)) stash++;
        else break;
        used++;
      end
      fills.push_back(real'(used) / real'(CONTEXTS));
      total += fills[t];
    end
    mean = total / real'(FILL_TABLES);
    deviation = 0.0;
    foreach (fills[i]) deviation += (fills[i] - mean) * (fills[i] - mean);
    deviation = $sqrt(deviation / real'(FILL_TABLES - 1));
  endfunction

  // Random flows learn until the first REASON_PASS_NO_ROOM. The model must name the same packet
  // as the block, and the fill at that point is reported beside the expectation for random
  // independent way choices.
  task automatic test_fill();
    pmap_frame voice[$];
    pmap_flight merged[$];
    pmap_flight first_model;
    pmap_flight first_block;
    int first[PORTS];
    int learned;
    int sent;
    real mean;
    real deviation;
    real fill;

    program_context();
    load_case("ctx_voice", voice);
    for (int p = 0; p < PORTS; p++) begin
      set_port_traffic(p, 5, 3, 80 + rng.below(20), 6);
      first[p] = admitted[p].size();
    end
    for (int i = 0; i < 16; i++) tx_queue[i % 2].push_back(clone_frame(voice[i], i % 2,
                                                                      CARRIER_COMPRESS, 0));
    first_model = null;
    first_block = null;
    sent = 0;
    while (first_model == null && first_block == null && sent < int'(CONTEXTS) + 1024 &&
           !finished) begin
      for (int i = 0; i < int'(FILL_BATCH); i++) begin
        tx_queue[sent % 2].push_back(fill_frame(voice[0], sent % 2, sent));
        sent++;
      end
      tx_enable = '{1'b1, 1'b1};
      drain(400000);
      merged_admissions(first, merged);
      foreach (merged[i]) begin
        if (first_model == null && merged[i].candidates[0].meta.reason == REASON_PASS_NO_ROOM)
          first_model = merged[i];
        if (first_block == null && merged[i].delivered &&
            merged[i].last_meta.reason == REASON_PASS_NO_ROOM)
          first_block = merged[i];
      end
    end

    check(first_model != null && first_block != null,
          $sformatf("%0d flows sent and no learning failure %s", sent,
                    first_model == null ? "predicted" : "seen"));
    if (first_model == null || first_block == null) return;
    check(first_model == first_block,
          $sformatf("the model's first learning failure is %s at S0 %0d, the block's %s at S0 %0d",
                    first_model.frame.name(), first_model.admit_cycle, first_block.frame.name(),
                    first_block.admit_cycle));
    learned = 0;
    foreach (merged[i]) begin
      if (merged[i] == first_model) break;
      if (merged[i].chosen != null && merged[i].chosen.learned) learned++;
    end
    fill = real'(learned) / real'(CONTEXTS);
    fill_monte_carlo(mean, deviation);
    $display("INFO fill: first learning failure after %0d contexts learned of %0d, fill %0.2f%%",
             learned, CONTEXTS, 100.0 * fill);
    $display("INFO fill: random independent way choices with a %0d-entry stash give %0.2f%% (standard deviation %0.2f%%, %0d tables)",
             STASH_DEPTH, 100.0 * mean, 100.0 * deviation, FILL_TABLES);
  endtask
