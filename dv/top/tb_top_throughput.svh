  // rate targets at 100 Gb/s per port
  localparam real CLOCK_HZ = 575.0e6;
  localparam real LINK_BITS_PER_SECOND = 100.0e9;
  localparam int unsigned ETHERNET_OVERHEAD_BYTES = 20;

  // Sizes listed as missing the bare byte rate at a growth of 64, each held to the rate listed
  // for it. The rates are listed to 0.1 Mpps, so a measurement that rounds to one meets it.
  localparam int unsigned KNOWN_LIMIT_GROWTH = 64;
  localparam int unsigned KNOWN_LIMIT_SIZES = 2;
  localparam int unsigned KNOWN_LIMIT_SIZE[KNOWN_LIMIT_SIZES] = '{65, 66};
  localparam real KNOWN_LIMIT_MPPS[KNOWN_LIMIT_SIZES] = '{187.3, 188.7};
  localparam real KNOWN_LIMIT_ROUNDING_MPPS = 0.05;

  // frames of a point: a few to settle, a span measured, a few left out while the next size starts
  localparam int unsigned RATE_WARM_FRAMES = 4;
  localparam int unsigned RATE_TAIL_FRAMES = 2;
  localparam int unsigned RATE_MIN_FRAMES = 12;

  // alternate slots only, the figure the lending rule exists to beat
  localparam real STRICT_ALTERNATION_MPPS = 143.75;

  function automatic real ethernet_rate(int unsigned size);
    return LINK_BITS_PER_SECOND / (real'(size + ETHERNET_OVERHEAD_BYTES) * 8.0);
  endfunction

  function automatic real bare_rate(int unsigned size);
    return LINK_BITS_PER_SECOND / (real'(size) * 8.0);
  endfunction

  // the listed rate of a size in packets per second, zero where none is listed
  function automatic real known_limit_rate(int unsigned size, int unsigned growth);
    if (growth != KNOWN_LIMIT_GROWTH) return 0.0;
    foreach (KNOWN_LIMIT_SIZE[i]) if (size == KNOWN_LIMIT_SIZE[i]) return KNOWN_LIMIT_MPPS[i] * 1.0e6;
    return 0.0;
  endfunction

  function automatic bit known_limit(int unsigned size, int unsigned growth);
    return known_limit_rate(size, growth) != 0.0;
  endfunction

  // the lowest rate that meets the listed one
  function automatic real known_limit_floor(int unsigned size, int unsigned growth);
    return known_limit_rate(size, growth) - KNOWN_LIMIT_ROUNDING_MPPS * 1.0e6;
  endfunction

  function automatic int unsigned carrier_for(int port, int unsigned growth);
    return growth == 0 ? CARRIER_PASS_PORT0 + port : CARRIER_GROWTH_64;
  endfunction

  // enough frames that the measured span covers a few slot frames
  function automatic int frames_for(int unsigned size, int unsigned growth, int unsigned span);
    int estimate;
    int measured;
    if (size <= WINDOW_BYTES)
      estimate = int'((size + growth + BEAT_BYTES - 1) / BEAT_BYTES);
    else
      estimate = int'((size + BEAT_BYTES - 1) / BEAT_BYTES) + 1;
    if (estimate < 2) estimate = 2;
    measured = (int'(span) + estimate - 1) / estimate;
    if (measured < int'(RATE_MIN_FRAMES)) measured = RATE_MIN_FRAMES;
    return int'(RATE_WARM_FRAMES + RATE_TAIL_FRAMES) + measured + 1;
  endfunction

  // admission rate, delivered packet rate and admission delay over the settled frames of a point
  function automatic void measure_point(pmap_rate_point point);
    for (int p = 0; p < PORTS; p++) begin
      int from;
      int to;
      longint delay_sum;
      from = point.first[p] + int'(RATE_WARM_FRAMES);
      to = point.first[p] + point.frames - 1 - int'(RATE_TAIL_FRAMES);
      point.measured[p] = to - from + 1;
      delay_sum = 0;
      point.delay_max[p] = 0;
      point.lost[p] = 0;
      for (int i = point.first[p]; i < point.first[p] + point.frames; i++)
        if (!admitted[p][i].delivered) point.lost[p]++;
      if (point.lost[p] != 0) continue;
      for (int i = from; i <= to; i++) begin
        pmap_flight flight;
        int window;
        int delay;
        flight = admitted[p][i];
        window = flight.frame.beats() < WINDOW_BEATS ? flight.frame.beats() : WINDOW_BEATS;
        delay = int'(flight.admit_cycle - flight.frame.beat_cycle[window-1]);
        delay_sum += longint'(delay);
        if (delay > point.delay_max[p]) point.delay_max[p] = delay;
      end
      point.delay_mean[p] = real'(delay_sum) / real'(point.measured[p]);
      point.admission_rate[p] = real'(to - from) /
          real'(admitted[p][to].admit_cycle - admitted[p][from].admit_cycle);
      point.packet_rate[p] = CLOCK_HZ * real'(to - from) /
          real'(admitted[p][to].out_cycle[$] - admitted[p][from].out_cycle[$]);
    end
  endfunction

  // both ports loaded with back-to-back frames of one size, every sink always ready
  task automatic test_throughput();
    pmap_frame sizes[$];
    pmap_frame port0[$];
    pmap_frame none[$];
    pmap_rate_point points[$];
    int unsigned sweep_sizes[$];
    int unsigned growths[2];
    int unsigned span;
    int first[PORTS];
    int last[PORTS];
    int next[PORTS];
    int lent[PORTS];
    string sweep;
    string table_path;
    int table_file;
    longint start_cycle;
    longint start_enabled;
    int below_ethernet;
    int below_bare;
    int limited;
    int lost;
    real worst_ethernet[2];
    real worst_bare[2];
    string worst_ethernet_at[2];
    string worst_bare_at[2];
    string band;

    if (!$value$plusargs("sweep=%s", sweep)) sweep = "reduced";
    if (!$value$plusargs("table=%s", table_path)) table_path = "";
    if (!$value$plusargs("span=%d", span)) span = 256;
    growths = '{0, KNOWN_LIMIT_GROWTH};
    for (int unsigned size = MIN_FRAME_BYTES; size <= SIZES_CASE_LAST; size++)
      if (sweep == "full" || size <= 256 || size % 16 == 0 || size == SIZES_CASE_LAST)
        sweep_sizes.push_back(size);

    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    egress_every = 64;
    egress_keep_bytes = 1'b0;

    // slot frame phase from 64-byte frames on port 0 alone
    for (int i = 0; i < 400; i++) port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
    run_phase(port0, none, first, last);
    find_slot_frame(first[0] + 8, last[0] - 8);
    if (slot_base < 0) return;

    start_cycle = cycle;
    start_enabled = enabled_cycle;
    foreach (growths[g]) begin
      for (int p = 0; p < PORTS; p++) begin
        first[p] = admitted[p].size();
        next[p] = first[p];
      end
      foreach (sweep_sizes[s]) begin
        pmap_rate_point point;
        pmap_frame source;
        source = frame_of_size(sizes, sweep_sizes[s], 0);
        if (source.data.size() != int'(sweep_sizes[s])) begin
          fail($sformatf("passthrough_sizes frame for %0d bytes holds %0d", sweep_sizes[s],
                         source.data.size()));
          return;
        end
        point = new(growths[g], sweep_sizes[s], frames_for(sweep_sizes[s], growths[g], span));
        for (int p = 0; p < PORTS; p++) begin
          point.first[p] = next[p];
          next[p] += point.frames;
          for (int i = 0; i < point.frames; i++)
            tx_queue[p].push_back(clone_frame(source, p, carrier_for(p, growths[g]), 0));
        end
        points.push_back(point);
      end
      tx_enable = '{1'b1, 1'b1};
      drain(2_000_000);
      for (int p = 0; p < PORTS; p++) begin
        last[p] = admitted[p].size() - 1;
        check(admitted[p].size() == next[p],
              $sformatf("growth %0d: port %0d admitted %0d frames, %0d were sent", growths[g], p,
                        admitted[p].size() - first[p], next[p] - first[p]));
      end
      if (admitted[0].size() != next[0] || admitted[1].size() != next[1]) return;
      check_slot_rules($sformatf("throughput slot rules at growth %0d", growths[g]), first, last,
                       lent);
    end
    check(cycle - start_cycle == enabled_cycle - start_enabled,
          $sformatf("pipe_en fell for %0d cycles in the sweep with every sink ready",
                    (cycle - start_cycle) - (enabled_cycle - start_enabled)));
    check(frames_dropped[0] == 0 && frames_dropped[1] == 0,
          $sformatf("%0d and %0d frames dropped", frames_dropped[0], frames_dropped[1]));
    check(frames_received[0] == admitted[0].size() && frames_received[1] == admitted[1].size(),
          $sformatf("received %0d and %0d frames of %0d and %0d", frames_received[0],
                    frames_received[1], admitted[0].size(), admitted[1].size()));

    // the table
    table_file = 0;
    if (table_path != "") begin
      table_file = $fopen(table_path, "w");
      if (table_file == 0) fail($sformatf("cannot write %s", table_path));
    end
    if (table_file != 0) begin
      $fwrite(table_file, "# top_throughput, %s sweep: both ports loaded, back-to-back frames, ",
              sweep);
      $fwrite(table_file, "sinks always ready, 575 MHz, pass-through\n");
      $fwrite(table_file, "# rates per port in Mpps; ethernet = 100e9 / ((size + 20) x 8), ");
      $fwrite(table_file, "bare = 100e9 / (size x 8)\n");
      $fwrite(table_file, "# admission per cycle = headers admitted per enabled cycle; delay = ");
      $fwrite(table_file, "enabled cycles from the last window beat to S0\n");
      $fwrite(table_file, "%6s %5s %4s %6s %9s %9s %9s %7s %9s %7s %7s %5s  %s\n", "growth",
              "size", "port", "frames", "admission", "measured", "ethernet", "ratio", "bare",
              "ratio", "delay", "max", "verdict");
    end
    below_ethernet = 0;
    below_bare = 0;
    limited = 0;
    lost = 0;
    band = "";
    for (int g = 0; g < 2; g++) begin
      worst_ethernet[g] = 1.0e9;
      worst_bare[g] = 1.0e9;
      worst_ethernet_at[g] = "";
      worst_bare_at[g] = "";
    end
    foreach (points[n]) begin
      pmap_rate_point point;
      int g;
      point = points[n];
      measure_point(point);
      g = point.growth == 0 ? 0 : 1;
      for (int p = 0; p < PORTS; p++) begin
        real ethernet;
        real bare;
        string verdict;
        ethernet = point.packet_rate[p] / ethernet_rate(point.size);
        bare = point.packet_rate[p] / bare_rate(point.size);
        verdict = "ok";
        if (point.lost[p] != 0) begin
          verdict = "LOST";
          lost++;
          fail($sformatf("%0d bytes growth %0d port %0d: %0d frames not delivered", point.size,
                         point.growth, p, point.lost[p]));
        end else if (ethernet < 1.0) begin
          verdict = "BELOW ETHERNET";
          below_ethernet++;
          fail($sformatf("%0d bytes growth %0d port %0d: %.2f Mpps, the Ethernet rate is %.2f",
                         point.size, point.growth, p, point.packet_rate[p] / 1.0e6,
                         ethernet_rate(point.size) / 1.0e6));
        end else if (bare < 1.0 && known_limit(point.size, point.growth)) begin
          if (point.packet_rate[p] >= known_limit_floor(point.size, point.growth)) begin
            verdict = "known limit";
            limited++;
          end else begin
            verdict = "BELOW LISTED";
            below_bare++;
            fail($sformatf("%0d bytes growth %0d port %0d: %.2f Mpps, below the %.1f Mpps listed for it",
                           point.size, point.growth, p, point.packet_rate[p] / 1.0e6,
                           known_limit_rate(point.size, point.growth) / 1.0e6));
          end
        end else if (bare < 1.0) begin
          verdict = "BELOW BARE";
          below_bare++;
          fail($sformatf("%0d bytes growth %0d port %0d: %.2f Mpps, the bare byte rate is %.2f",
                         point.size, point.growth, p, point.packet_rate[p] / 1.0e6,
                         bare_rate(point.size) / 1.0e6));
        end
        if (point.lost[p] == 0) begin
          if (ethernet < worst_ethernet[g]) begin
            worst_ethernet[g] = ethernet;
            worst_ethernet_at[g] = $sformatf("%0d bytes port %0d (%.1f against %.1f Mpps)",
                                             point.size, p, point.packet_rate[p] / 1.0e6,
                                             ethernet_rate(point.size) / 1.0e6);
          end
          if (bare < worst_bare[g] && !known_limit(point.size, point.growth)) begin
            worst_bare[g] = bare;
            worst_bare_at[g] = $sformatf("%0d bytes port %0d (%.1f against %.1f Mpps)",
                                         point.size, p, point.packet_rate[p] / 1.0e6,
                                         bare_rate(point.size) / 1.0e6);
          end
          if (known_limit(point.size, point.growth))
            band = {band, $sformatf(" %0d/%0d %.1f/%.1f/%.1f", point.size, p,
                                    point.packet_rate[p] / 1.0e6,
                                    known_limit_rate(point.size, point.growth) / 1.0e6,
                                    bare_rate(point.size) / 1.0e6)};
        end
        if (table_file != 0)
          $fwrite(table_file, "%6d %5d %4d %6d %9.4f %9.2f %9.2f %7.3f %9.2f %7.3f %7.2f %5d  %s\n",
                  point.growth, point.size, p, point.measured[p], point.admission_rate[p],
                  point.packet_rate[p] / 1.0e6, ethernet_rate(point.size) / 1.0e6, ethernet,
                  bare_rate(point.size) / 1.0e6, bare, point.delay_mean[p], point.delay_max[p],
                  verdict);
      end
    end

    $display("INFO throughput %s sweep: %0d sizes from %0d to %0d bytes at growth 0 and %0d, both ports, %0d cycles",
             sweep, sweep_sizes.size(), sweep_sizes[0], sweep_sizes[$], KNOWN_LIMIT_GROWTH,
             cycle - start_cycle);
    for (int g = 0; g < 2; g++)
      $display("INFO throughput growth %0d: lowest Ethernet ratio %.3f at %s; lowest bare ratio %.3f at %s",
               growths[g], worst_ethernet[g], worst_ethernet_at[g], worst_bare[g],
               worst_bare_at[g]);
    $display("INFO throughput known limit (size/port measured/listed/bare Mpps):%s", band);
    $display("INFO throughput: %0d points below the Ethernet rate, %0d below the bare rate outside the known limit, %0d in the known limit, %0d with losses",
             below_ethernet, below_bare, limited, lost);

    throughput_modes(sweep, sweep_sizes, span, table_file);
    if (table_file != 0) begin
      $fclose(table_file);
      $display("INFO throughput table written to %s", table_path);
    end

    // elements still waiting are placed before the counters are read
    if (modes_element_load) begin
      modes_element_load = 1'b0;
      feedback_settle();
    end
  endtask

  // design review: alternating slots alone give 65-byte frames growing by 64 only 143.75 Mpps;
  // lending must lift both loaded ports to the Ethernet rate while each owner keeps its slots
  task automatic test_lending_rate();
    pmap_frame sizes[$];
    pmap_frame port0[$];
    pmap_frame port1[$];
    pmap_frame none[$];
    int first[PORTS];
    int last[PORTS];
    int lent[PORTS];
    pmap_rate_point point;
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);

    for (int i = 0; i < 400; i++) port0.push_back(clone_frame(sizes[0], 0, CARRIER_PASS_PORT0, 0));
    run_phase(port0, none, first, last);
    find_slot_frame(first[0] + 8, last[0] - 8);
    if (slot_base < 0) return;

    port0.delete();
    for (int i = 0; i < 300; i++) begin
      port0.push_back(clone_frame(sizes[2], 0, CARRIER_GROWTH_64, 0));
      port1.push_back(clone_frame(sizes[2], 1, CARRIER_GROWTH_64, 0));
    end
    run_phase(port0, port1, first, last);
    check(last[0] - first[0] == 299 && last[1] - first[1] == 299,
          $sformatf("admitted %0d and %0d of 300 frames per port", last[0] - first[0] + 1,
                    last[1] - first[1] + 1));
    check_slot_rules("both ports 65 bytes growth 64", first, last, lent);
    check_ownership("both ports 65 bytes growth 64", first, last);
    check(lent[0] + lent[1] > 0, "no header of either port entered in a lent slot");

    point = new(KNOWN_LIMIT_GROWTH, 65, 300);
    point.first = first;
    measure_point(point);
    for (int p = 0; p < PORTS; p++) begin
      check(point.lost[p] == 0, $sformatf("port %0d: %0d frames not delivered", p, point.lost[p]));
      check(point.packet_rate[p] >= ethernet_rate(65),
            $sformatf("port %0d: %.2f Mpps, the Ethernet rate of 65-byte frames is %.2f", p,
                      point.packet_rate[p] / 1.0e6, ethernet_rate(65) / 1.0e6));
      $display("INFO lending rate port %0d: %.2f Mpps (%.4f headers per cycle), Ethernet %.2f, alternate slots alone %.2f, bare %.2f (known limit), delay mean %.2f max %0d",
               p, point.packet_rate[p] / 1.0e6, point.admission_rate[p],
               ethernet_rate(65) / 1.0e6, STRICT_ALTERNATION_MPPS, bare_rate(65) / 1.0e6,
               point.delay_mean[p], point.delay_max[p]);
    end
  endtask
