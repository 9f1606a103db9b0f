  // slot frame phase: enabled cycle residue (mod 64) of frame count 30, found from the traffic
  int slot_base = -1;

  localparam int unsigned SLOT_FRAME = 1 << SLOT_FRAME_W;
  localparam int unsigned MAINT_SPACING = MAINT_SLOT_ODD - MAINT_SLOT_EVEN;

  function automatic int modulo(longint value, int unsigned base);
    longint remainder;
    remainder = value % longint'(base);
    if (remainder < 0) remainder += longint'(base);
    return int'(remainder);
  endfunction

  function automatic bit maintenance_slot(longint at, int base);
    int position;
    position = modulo(at - longint'(base), SLOT_FRAME);
    return position == 0 || position == int'(MAINT_SPACING);
  endfunction

  function automatic int slot_owner(longint at);
    return modulo(at - longint'(slot_base) + longint'(MAINT_SLOT_EVEN), SLOT_FRAME) % 2;
  endfunction

  function automatic longint next_open_slot(longint at);
    while (maintenance_slot(at, slot_base)) at++;
    return at;
  endfunction

  function automatic int growth_of(pmap_flight flight);
    carrier_entry_t entry;
    entry = model.tables.carrier_entry(flight.candidates[0].bank, flight.frame.carrier);
    return int'(entry.growth_bytes) > int'(MAX_GROWTH_BYTES) ? int'(MAX_GROWTH_BYTES) :
        int'(entry.growth_bytes);
  endfunction

  function automatic bit later_beat_at(pmap_flight flight, longint at);
    for (int k = WINDOW_BEATS; k < flight.frame.beat_cycle.size(); k++)
      if (flight.frame.beat_cycle[k] == at) return 1'b1;
    return 1'b0;
  endfunction

  // credit counter: loaded in the admission slot with the reservation minus one (plus one for a
  // later beat taken in that slot), then down by one in every cycle that takes no later beat; the
  // next header is offered once it is zero and reaches S0 a cycle after that
  function automatic longint credit_free(pmap_flight flight);
    int reserve;
    int count;
    longint at;
    if (flight.frame.beats() <= WINDOW_BEATS)
      reserve = (flight.frame.data.size() + growth_of(flight) + BEAT_BYTES - 1) / BEAT_BYTES;
    else
      reserve = WINDOW_BEATS + 1;
    at = flight.admit_cycle - 1;
    count = reserve - 1 + (later_beat_at(flight, at) ? 1 : 0);
    while (count > 0) begin
      at++;
      if (!later_beat_at(flight, at)) count--;
    end
    return at + 2;
  endfunction

  // a header reaches S0 no earlier than two cycles after the beat that completes its window
  function automatic longint window_ready(pmap_flight flight);
    int needed;
    needed = flight.frame.beats() < WINDOW_BEATS ? flight.frame.beats() : WINDOW_BEATS;
    return flight.frame.beat_cycle[needed-1] + 2;
  endfunction

  // no header ever enters before its port's credit and its own window allow
  function automatic void check_credit_bounds(int port);
    for (int i = 1; i < admitted[port].size(); i++) begin
      pmap_flight now;
      pmap_flight next;
      longint earliest;
      now = admitted[port][i-1];
      next = admitted[port][i];
      earliest = credit_free(now);
      if (window_ready(next) > earliest) earliest = window_ready(next);
      check(next.admit_cycle >= earliest,
            $sformatf("%s at S0 %0d cycles after %s, its credit and window allow %0d",
                      next.frame.name(), next.admit_cycle - now.admit_cycle, now.frame.name(),
                      earliest - now.admit_cycle));
    end
  endfunction

  // the lending phase: every cycle but the two maintenance slots admits a header
  function automatic void find_slot_frame(int first, int last);
    longint start;
    longint stop;
    bit taken[longint];
    longint missing[$];
    int residue;
    start = admitted[0][first].admit_cycle;
    stop = admitted[0][last].admit_cycle;
    for (int i = first; i <= last; i++) taken[admitted[0][i].admit_cycle] = 1'b1;
    for (longint at = start; at <= stop; at++) if (!taken.exists(at)) missing.push_back(at);
    checks++;
    if (missing.size() == 0) begin
      fail("lending phase: no maintenance slot seen");
      return;
    end
    residue = modulo(missing[0], SLOT_FRAME);
    for (int orientation = 0; orientation < 2; orientation++) begin
      int base;
      bit consistent;
      base = orientation == 0 ? residue : modulo(longint'(residue) - longint'(MAINT_SPACING), SLOT_FRAME);
      consistent = 1'b1;
      for (longint at = start; at <= stop; at++)
        if (maintenance_slot(at, base) == taken.exists(at)) consistent = 1'b0;
      if (consistent) begin
        slot_base = base;
        break;
      end
    end
    if (slot_base < 0) begin
      string pattern;
      pattern = "";
      for (int i = 0; i < missing.size() && i < 12; i++)
        pattern = {pattern, $sformatf(" %0d", missing[i] - start)};
      fail($sformatf("lending phase: %0d headers in %0d enabled cycles, expected all but %s",
                     last - first + 1, stop - start + 1,
                     $sformatf("two maintenance slots in %0d; cycles without admission:%s",
                               SLOT_FRAME, pattern)));
    end
  endfunction

  // one port alone: each header enters at the first open slot its credit and window allow
  function automatic void check_lending(string label, int port, int first, int last);
    longint span;
    int wrong;
    wrong = 0;
    for (int i = first; i < last; i++) begin
      pmap_flight now;
      pmap_flight next;
      longint expected;
      now = admitted[port][i];
      next = admitted[port][i+1];
      expected = credit_free(now);
      if (window_ready(next) > expected) expected = window_ready(next);
      expected = next_open_slot(expected);
      checks++;
      if (next.admit_cycle != expected) begin
        wrong++;
        if (wrong <= 4)
          fail($sformatf("%s: header %0d at S0 %0d cycles after the one before, expected %0d",
                         label, i + 1 - first, next.admit_cycle - now.admit_cycle,
                         expected - now.admit_cycle));
      end
    end
    span = admitted[port][last].admit_cycle - admitted[port][first].admit_cycle + 1;
    $display("INFO %s: %0d headers in %0d enabled cycles, %0d off the slot and credit rules", label,
             last - first + 1, span, wrong);
  endfunction

  // both ports saturated: each owns its own parity, the maintenance slots stay empty
  function automatic void check_ownership(string label, int first[PORTS], int last[PORTS]);
    int count[PORTS];
    int lost;
    lost = 0;
    for (int p = 0; p < PORTS; p++) begin
      count[p] = 0;
      for (int i = first[p]; i <= last[p]; i++) begin
        pmap_flight flight;
        flight = admitted[p][i];
        checks++;
        if (maintenance_slot(flight.admit_cycle, slot_base))
          fail($sformatf("%s: port %0d header entered in a maintenance slot", label, p));
        if (slot_owner(flight.admit_cycle) != p && flight.other_waiting) begin
          lost++;
          if (lost <= 4)
            fail($sformatf("%s: port %0d took port %0d's slot while port %0d's header waited",
                           label, p, 1 - p, 1 - p));
        end
        count[p]++;
      end
    end
    $display("INFO %s: %0d and %0d headers, %0d owner slots lost", label, count[0], count[1], lost);
  endfunction

  // both ports loaded: a header enters in the first cycle its credit and window allow, unless that
  // cycle is a maintenance slot or belongs to the other port and the other port fills it; a
  // header that enters in the other port's cycle is a lent slot
  function automatic void check_slot_rules(string label, int first[PORTS], int last[PORTS],
                                           output int lent[PORTS]);
    int taken_by[longint];
    bit element_at[longint];
    int wrong;
    wrong = 0;
    for (int p = 0; p < PORTS; p++)
      for (int i = first[p]; i <= last[p]; i++) taken_by[admitted[p][i].admit_cycle] = p;

    // a feedback element placed in S0 between two headers may have taken any cycle of its range
    foreach (fb_records[r])
      if (fb_records[r].entered && fb_records[r].earliest >= 0)
        for (longint at = fb_records[r].earliest; at <= fb_records[r].latest; at++)
          element_at[at] = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      lent[p] = 0;
      for (int i = first[p] + 1; i <= last[p]; i++) begin
        pmap_flight now;
        pmap_flight next;
        longint ready;
        longint held;
        bit fair;
        now = admitted[p][i-1];
        next = admitted[p][i];
        ready = credit_free(now);
        if (window_ready(next) > ready) ready = window_ready(next);
        fair = next.admit_cycle >= ready && !maintenance_slot(next.admit_cycle, slot_base);
        held = -1;
        for (longint at = ready; at < next.admit_cycle && fair; at++)
          if (!maintenance_slot(at, slot_base) && !element_at.exists(at) &&
              !(slot_owner(at) != p && taken_by.exists(at) && taken_by[at] != p)) begin
            fair = 1'b0;
            held = at;
          end
        if (slot_owner(next.admit_cycle) != p) lent[p]++;
        checks++;
        if (!fair) begin
          wrong++;
          if (wrong <= 4)
            fail($sformatf("%s: %s at S0 %0d cycles after it could enter (%0d after %s)%s", label,
                           next.frame.name(), next.admit_cycle - ready,
                           next.admit_cycle - now.admit_cycle, now.frame.name(),
                           held < 0 ? "" : $sformatf(", cycle %0d owned by port %0d went %s",
                           held - ready, slot_owner(held), taken_by.exists(held) ?
                           $sformatf("to port %0d", taken_by[held]) : "empty")));
        end
      end
    end
    $display("INFO %s: %0d and %0d headers, %0d and %0d in lent slots, %0d off the slot rules",
             label, last[0] - first[0] + 1, last[1] - first[1] + 1, lent[0], lent[1], wrong);
  endfunction

  task automatic run_phase(pmap_frame port0[$], pmap_frame port1[$], output int first[PORTS],
                           output int last[PORTS]);
    for (int p = 0; p < PORTS; p++) first[p] = admitted[p].size();
    foreach (port0[i]) tx_queue[0].push_back(port0[i]);
    foreach (port1[i]) tx_queue[1].push_back(port1[i]);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    for (int p = 0; p < PORTS; p++) last[p] = admitted[p].size() - 1;
  endtask

  task automatic test_shaping_lending();
    pmap_frame sizes[$];
    pmap_frame port0[$];
    pmap_frame port1[$];
    pmap_frame none[$];
    int first[PORTS];
    int last[PORTS];
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);

    // 64-byte frames with no growth, port 1 idle: one header every open cycle
    for (int i = 0; i < 400; i++) port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
    run_phase(port0, none, first, last);
    find_slot_frame(first[0] + 8, last[0] - 8);
    if (slot_base < 0) return;
    check_lending("lending 64 bytes growth 0", 0, first[0] + 8, last[0]);

    // 64 bytes growing by up to 64: two beats each
    port0.delete();
    for (int i = 0; i < 200; i++) port0.push_back(clone_frame(sizes[0], 0, CARRIER_GROWTH_64, 0));
    run_phase(port0, none, first, last);
    check_lending("lending 64 bytes growth 64", 0, first[0], last[0]);

    // 65 bytes growing by up to 64: three beats each
    port0.delete();
    for (int i = 0; i < 200; i++) port0.push_back(clone_frame(sizes[2], 0, CARRIER_GROWTH_64, 0));
    run_phase(port0, none, first, last);
    check_lending("lending 65 bytes growth 64", 0, first[0], last[0]);

    // 128 bytes growing by up to 32: three beats each, on port 1 with port 0 idle
    port1.delete();
    for (int i = 0; i < 100; i++) port1.push_back(clone_frame(sizes[128], 1, CARRIER_GROWTH_32, 0));
    run_phase(none, port1, first, last);
    check_lending("lending 128 bytes growth 32 on port 1", 1, first[1], last[1]);

    // frames longer than the window: a beat per cycle and one beat of margin
    port0.delete();
    for (int i = 0; i < 40; i++) port0.push_back(clone_frame(sizes[1], 0, CARRIER_PASS_PORT0, 0));
    run_phase(port0, none, first, last);
    check_lending("lending 1518 bytes", 0, first[0], last[0]);

    // both ports saturated with 64-byte frames: each keeps its own slots
    port0.delete();
    port1.delete();
    for (int i = 0; i < 300; i++) begin
      port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
      port1.push_back(clone_frame(sizes[0], 1, CARRIER_PASS_PORT1, 0));
    end
    run_phase(port0, port1, first, last);
    check_ownership("both ports 64 bytes", first, last);
  endtask
