  // carriers of the default programme
  localparam int unsigned CARRIER_PASS_PORT0 = 1;
  localparam int unsigned CARRIER_PASS_PORT1 = 2;
  localparam int unsigned CARRIER_DISABLED = 3;
  localparam int unsigned CARRIER_STRICT = 4;
  localparam int unsigned CARRIER_IP_ONLY = 5;
  localparam int unsigned CARRIER_COMMIT = 6;
  localparam int unsigned CARRIER_GROWTH_64 = 7;
  localparam int unsigned CARRIER_GROWTH_32 = 8;
  localparam int unsigned CARRIER_VOICE_FIRST = 12;
  localparam int unsigned CARRIER_VOICE_COUNT = 4;

  // classifier entries of the default programme
  localparam int unsigned CLASS_STRICT_IPV6 = 0;
  localparam int unsigned CLASS_STRICT = 1;
  localparam int unsigned CLASS_IP_ONLY = 2;
  localparam int unsigned CLASS_VOICE = 3;
  localparam int unsigned CLASS_INVALID = 4;
  localparam int unsigned CLASS_COMMIT = 5;
  localparam int unsigned CLASS_CATCH_ALL = CLASS_ENTRIES - 1;

  function automatic logic [31:0] carrier_word(bit enable, mode_e mode, int unsigned profile,
                                               int unsigned parse_start, int unsigned growth);
    carrier_entry_t entry;
    entry = '0;
    entry.enable = enable;
    entry.mode = mode;
    entry.profile = PROFILE_W'(profile);
    entry.parse_start = PARSER_STATE_W'(parse_start);
    entry.growth_bytes = 7'(growth);
    return 32'(entry);
  endfunction

  function automatic bit case_carrier_parses(int unsigned carrier);
    return carrier == CARRIER_STRICT || carrier == CARRIER_IP_ONLY;
  endfunction

  task automatic write_class_entry(int index, class_key_t key, class_key_t mask, bit valid,
                                   mode_e mode, int unsigned profile);
    class_entry_t entry;
    class_result_t result;
    logic [CLASS_ENTRY_WORDS*32-1:0] raw;
    result = '0;
    result.valid = valid;
    result.mode = mode;
    result.profile = PROFILE_W'(profile);
    entry = '0;
    entry.key = (CLASS_KEY_WORDS * 32)'(key);
    entry.mask = (CLASS_KEY_WORDS * 32)'(mask);
    entry.result = 32'(result);
    raw = entry;
    for (int w = 0; w < CLASS_ENTRY_WORDS; w++)
      axil_write(REG_CLASS_BASE + AXIL_ADDR_W'(index * CLASS_STRIDE + 4 * w), raw[32*w+:32]);
  endtask

  task automatic write_parser_entry(int index, parser_entry_t entry);
    logic [PARSER_ENTRY_WORDS*32-1:0] raw;
    raw = entry;
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++)
      axil_write(REG_PARSER_BASE + AXIL_ADDR_W'(index * PARSER_STRIDE + 4 * w), raw[32*w+:32]);
  endtask

  task automatic write_carrier(int unsigned carrier, logic [31:0] word);
    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * carrier), word);
  endtask

  // classifier: pass for every parsed flow of the parsing carriers; the last entry and the
  // invalid entry would compress or decompress everything if order or valid were ignored
  task automatic program_classifier();
    class_key_t key;
    class_key_t mask;

    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_STRICT);
    mask.carrier = '1;
    key.ip_version6 = 1'b1;
    mask.ip_version6 = 1'b1;
    write_class_entry(CLASS_STRICT_IPV6, key, mask, 1'b1, MODE_PASS, 2);

    mask.ip_version6 = 1'b0;
    key.ip_version6 = 1'b0;
    write_class_entry(CLASS_STRICT, key, mask, 1'b1, MODE_PASS, 1);

    key.carrier = CARRIER_W'(CARRIER_IP_ONLY);
    write_class_entry(CLASS_IP_ONLY, key, mask, 1'b1, MODE_PASS, 3);

    key.carrier = CARRIER_W'(CARRIER_VOICE_FIRST);
    mask.carrier = ~CARRIER_W'(CARRIER_VOICE_COUNT - 1);
    write_class_entry(CLASS_VOICE, key, mask, 1'b1, MODE_PASS, 4);

    write_class_entry(CLASS_INVALID, '0, '0, 1'b0, MODE_DECOMPRESS, 5);

    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_COMMIT);
    mask.carrier = '1;
    write_class_entry(CLASS_COMMIT, key, mask, 1'b1, MODE_PASS, 6);

    write_class_entry(CLASS_CATCH_ALL, '0, '0, 1'b1, MODE_COMPRESS, 7);
  endtask

  task automatic program_carriers();
    write_carrier(CARRIER_PASS_PORT0, carrier_word(1'b1, MODE_PASS, 0, PARSE_START_STRICT, 0));
    write_carrier(CARRIER_PASS_PORT1, carrier_word(1'b1, MODE_PASS, 0, PARSE_START_STRICT, 0));
    write_carrier(CARRIER_DISABLED, carrier_word(1'b0, MODE_COMPRESS, 1, PARSE_START_STRICT, 0));
    write_carrier(CARRIER_STRICT, carrier_word(1'b1, MODE_COMPRESS, 1, PARSE_START_STRICT, 16));
    write_carrier(CARRIER_IP_ONLY, carrier_word(1'b1, MODE_COMPRESS, 3, PARSE_START_IP_ONLY, 8));
    write_carrier(CARRIER_COMMIT, carrier_word(1'b1, MODE_PASS, 0, PARSE_START_STRICT, 0));
    write_carrier(CARRIER_GROWTH_64, carrier_word(1'b1, MODE_PASS, 0, PARSE_START_STRICT, 64));
    write_carrier(CARRIER_GROWTH_32, carrier_word(1'b1, MODE_PASS, 0, PARSE_START_STRICT, 32));
    for (int unsigned c = 0; c < CARRIER_VOICE_COUNT; c++)
      write_carrier(CARRIER_VOICE_FIRST + c,
                    carrier_word(1'b1, MODE_COMPRESS, 4, PARSE_START_STRICT, 64));
  endtask

  task automatic program_defaults();
    axil_write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_DONE_BIT);
    program_parser();
    program_classifier();
    program_carriers();
    commit_tables();
  endtask

  // reset and start-up

  task automatic apply_reset(int cycles);
    #0.3;
    rst_n = 1'b0;
    model.reset();
    clear_run_state();
    repeat (cycles) @(posedge clk);
    #0.6;
    rst_n = 1'b1;
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      axil_read(REG_STATUS, status);
      if (cycle - start > longint'(4 * CLEAR_CYCLES + 1000)) begin
        fail("STATUS.init_done never rose");
        return;
      end
    end while (!status[STATUS_INIT_DONE_BIT] && !finished);
  endtask

  task automatic start_block();
    apply_reset(8);
    wait_init_done();
    program_defaults();
  endtask

  // commit with no traffic in its window: lock, flip, copy, unlock, interrupt
  task automatic commit_tables();
    logic [31:0] status;
    longint start;
    axil_write_expect(REG_COMMIT, 32'h1, RESP_OKAY);
    model.commit_request();
    start = cycle;
    while (!irq && !finished) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("commit_done interrupt never rose");
        break;
      end
    end
    model.commit_flip();
    model.commit_done();
    commit_window = 1'b0;
    axil_read(REG_STATUS, status);
    check(status[STATUS_ACTIVE_BANK_BIT] == model.bank_active[0],
          $sformatf("STATUS.active_bank %0b after commit, expected %0d",
                    status[STATUS_ACTIVE_BANK_BIT], model.bank_active));
    check(status[STATUS_SHADOW_LOCKED_BIT] == 1'b0 && status[STATUS_COMMIT_BUSY_BIT] == 1'b0,
          $sformatf("STATUS %08h after commit_done: shadow still locked or commit busy", status));
    axil_read(REG_IRQ_STATUS, status);
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE_BIT);
  endtask

  // traffic

  task automatic load_case(string name, ref pmap_frame frames[$]);
    int count;
    count = read_case(case_folder, name, frames);
    if (count <= 0) begin
      fail($sformatf("cannot read case %s from %s", name, case_folder));
      report_and_finish();
    end
  endtask

  task automatic queue_frames(pmap_frame frames[$]);
    foreach (frames[i]) tx_queue[frames[i].port].push_back(frames[i]);
  endtask

  function automatic pmap_frame clone_frame(pmap_frame source, int unsigned port,
                                            int unsigned carrier, int unsigned gap);
    pmap_frame frame;
    frame = new(port, carrier, port[0], gap, source.data, source.case_name, source.case_index);
    return frame;
  endfunction

  function automatic bit quiet();
    for (int p = 0; p < PORTS; p++) begin
      if (tx_queue[p].size() != 0 || tx_frame[p] != null || admit_pending[p].size() != 0 ||
          egress_queue[p].size() != 0)
        return 1'b0;
    end
    return in_flight.size() == 0;
  endfunction

  task automatic drain(longint limit);
    longint start;
    int still;
    start = cycle;
    still = 0;
    while (still < 2 * PIPE_DEPTH && !finished) begin
      @(posedge clk);
      still = quiet() ? still + 1 : 0;
      if (cycle - start > limit) begin
        fail($sformatf("traffic did not drain in %0d cycles: queued %0d/%0d, window %0d/%0d, in flight %0d, egress %0d/%0d",
                       limit, tx_queue[0].size(), tx_queue[1].size(), admit_pending[0].size(),
                       admit_pending[1].size(), in_flight.size(), egress_queue[0].size(),
                       egress_queue[1].size()));
        return;
      end
    end
  endtask

  function automatic void set_port_traffic(int port, int unsigned gap_percent, int unsigned gap_max,
                                           int unsigned ready_percent, int unsigned burst);
    tx_gap_percent[port] = gap_percent;
    tx_gap_max[port] = gap_max;
    sink_ready_percent[port] = ready_percent;
    sink_burst[port] = burst;
    sink_strict[port] = ready_percent >= 100;
  endfunction

  // counters and interrupt status against the model
  task automatic check_counters();
    logic [31:0] value;
    for (int p = 0; p < PORTS; p++) check_credit_bounds(p);
    for (int p = 0; p < PORTS; p++)
      for (int i = 0; i < PORT_COUNTERS; i++)
        axil_read(REG_PORT_COUNTER_BASE + AXIL_ADDR_W'(p * PORT_COUNTER_STRIDE + 4 * i), value);
    for (int i = 0; i < GLOBAL_COUNTERS; i++)
      axil_read(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * i), value);
    axil_read(REG_IRQ_STATUS, value);
  endtask

  // tests

  task automatic test_passthrough_sizes();
    pmap_frame frames[$];
    load_case("passthrough_sizes", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    check(frames_received[0] == 1455 && frames_received[1] == 1455,
          $sformatf("received %0d and %0d frames, expected 1455 on each port", frames_received[0],
                    frames_received[1]));
  endtask

  task automatic test_backpressure();
    pmap_frame frames[$];
    pmap_frame more[$];
    load_case("rtp_voice", frames);
    load_case("ipv6_flows", more);
    frames = {frames, more};
    more.delete();
    load_case("ipv4_options", more);
    frames = {frames, more};
    set_port_traffic(0, 10, 4, 25, 24);
    set_port_traffic(1, 10, 4, 100, 0);
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    drain(800000);
    check(frames_received[1] == frames_admitted[1] - frames_dropped[1],
          "port 1 did not deliver every admitted frame");
  endtask

  function automatic void set_case_reasons();
    case_reason["parse_errors"] = REASON_DROP_PARSE;
    case_reason["truncated"] = REASON_DROP_TRUNC;
    case_reason["cut_payload"] = REASON_PASS_CONFIG;
    case_reason["truncated_long"] = REASON_PASS_CONFIG;
    case_reason["short_padded"] = REASON_PASS_CONFIG;
    case_reason["ipv6_flows"] = REASON_PASS_CONFIG;
  endfunction

  task automatic test_parse_error();
    pmap_frame frames[$];
    pmap_frame errors_case[$];
    pmap_frame truncated_case[$];
    pmap_frame more[$];
    set_case_reasons();
    load_case("parse_errors", errors_case);
    load_case("truncated", truncated_case);
    frames = {errors_case, truncated_case};
    foreach (errors_case[i]) begin
      if (i % 4 == 0)
        frames.push_back(clone_frame(errors_case[i], errors_case[i].port, CARRIER_DISABLED, 0));
      if (i % 4 == 1)
        frames.push_back(clone_frame(errors_case[i], errors_case[i].port,
                                     CARRIER_PASS_PORT0 + errors_case[i].port, 0));
    end
    foreach (truncated_case[i])
      if (i % 5 == 0)
        frames.push_back(clone_frame(truncated_case[i], truncated_case[i].port, CARRIER_DISABLED, 0));
    load_case("short_padded", more);
    frames = {frames, more};
    more.delete();
    load_case("cut_payload", more);
    frames = {frames, more};
    more.delete();
    load_case("truncated_long", more);
    frames = {frames, more};
    more.delete();
    load_case("ipv4_options", more);
    frames = {frames, more};
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 5, 3, 100, 0);
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);

    check(frames_dropped[0] + frames_dropped[1] >= errors_case.size() + truncated_case.size(),
          $sformatf("%0d frames dropped, the parse error and truncated cases hold %0d",
                    frames_dropped[0] + frames_dropped[1],
                    errors_case.size() + truncated_case.size()));
  endtask

  task automatic test_random();
    pmap_frame frames[$];
    int rotate;
    set_case_reasons();
    load_case("mixed", frames);
    rotate = int'(rng.below(frames.size()));
    for (int i = 0; i < rotate; i++) frames.push_back(frames.pop_front());
    // one seed in three keeps each port's sink ready, so its egress timing is checked too
    for (int p = 0; p < PORTS; p++)
      set_port_traffic(p, 15 + rng.below(20), 6, seed % 3 == p ? 100 : 60 + rng.below(40), 12);
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    drain(800000);
  endtask

  localparam int unsigned SIZES_CASE_LAST = 1518;

  // a frame of the given size from the sizes case: variant 0 from the ascending port 0 list,
  // variant 1 from the descending port 1 list
  function automatic pmap_frame frame_of_size(pmap_frame sizes[$], int unsigned size, int variant);
    return variant == 0 ? sizes[2*(size-MIN_FRAME_BYTES)] : sizes[2*(SIZES_CASE_LAST-size)+1];
  endfunction

  // sizes on both sides of the three-beat window, gaps inside and between frames
  task automatic test_window_gaps();
    pmap_frame sizes[$];
    pmap_frame frames[$];
    int sent[PORTS];
    int unsigned carriers[4];
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) begin
      set_port_traffic(p, 30, 6, 100, 0);
      sent[p] = 0;
    end
    for (int unsigned size = 120; size <= 264; size++) begin
      for (int p = 0; p < PORTS; p++) begin
        carriers = '{CARRIER_PASS_PORT0 + p, CARRIER_GROWTH_64, CARRIER_STRICT, CARRIER_IP_ONLY};
        frames.push_back(clone_frame(frame_of_size(sizes, size, p), p, carriers[rng.below(4)],
                                     rng.below(4)));
        sent[p]++;
      end
    end
    for (int i = 0; i < 24; i++) begin
      for (int p = 0; p < PORTS; p++) begin
        frames.push_back(clone_frame(frame_of_size(sizes, 265 + rng.below(SIZES_CASE_LAST - 264), 1 - p), p,
                                     CARRIER_PASS_PORT0 + p, rng.below(3)));
        sent[p]++;
      end
    end
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    check(frames_received[0] == sent[0] && frames_received[1] == sent[1],
          $sformatf("received %0d and %0d frames, sent %0d and %0d", frames_received[0],
                    frames_received[1], sent[0], sent[1]));
    check(gap_checks > 0, "no ingress gap was compared on egress");
  endtask

  localparam int unsigned LONG_STALL_CYCLES = 5000;
  localparam int unsigned STALL_SETTLE_CYCLES = 100;

  // one egress port held off for thousands of cycles with frames in flight, each port in turn
  task automatic test_long_stall();
    pmap_frame sizes[$];
    pmap_flight held[$];
    logic [31:0] sweep_before;
    logic [31:0] sweep_during;
    logic [31:0] sweep_after;
    longint start;
    int disabled;
    int sent[PORTS];
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) begin
      set_port_traffic(p, 10, 3, 100, 0);
      sent[p] = 0;
    end

    for (int stalled = 0; stalled < PORTS; stalled++) begin
      for (int i = 0; i < 60; i++)
        for (int p = 0; p < PORTS; p++) begin
          tx_queue[p].push_back(clone_frame(sizes[(97 * i + 31 * p + 13 * stalled) % sizes.size()],
                                            p, CARRIER_PASS_PORT0 + p, 0));
          sent[p]++;
        end
      tx_enable = '{1'b1, 1'b1};

      // headers in flight and the port in mid-frame on egress
      start = cycle;
      while (!(in_flight.size() >= 4 && egress_queue[stalled].size() != 0 &&
               egress_queue[stalled][0].out_beats > 0) && !finished) begin
        @(posedge clk);
        if (cycle - start > 20000) begin
          fail($sformatf("port %0d never had frames in flight and a frame mid-egress", stalled));
          return;
        end
      end
      held.delete();
      foreach (in_flight[tag]) held.push_back(in_flight[tag]);
      sink_strict[stalled] = 1'b0;
      sink_stall[stalled] = LONG_STALL_CYCLES;

      // the sweep pointer stands still with the pipeline
      wait_cycles(STALL_SETTLE_CYCLES);
      axil_read(REG_SWEEP, sweep_before);
      disabled = 0;
      while (sink_stall[stalled] > int'(STALL_SETTLE_CYCLES) && !finished) begin
        @(posedge clk);
        if (!probe_pipe_en) disabled++;
      end
      axil_read(REG_SWEEP, sweep_during);
      check(sweep_during == sweep_before,
            $sformatf("sweep pointer moved from %0d to %0d while the pipeline was frozen",
                      sweep_before, sweep_during));
      check(disabled >= int'(LONG_STALL_CYCLES) - 3 * int'(STALL_SETTLE_CYCLES),
            $sformatf("pipe_en low in %0d cycles of a %0d-cycle stall on port %0d", disabled,
                      LONG_STALL_CYCLES, stalled));
      $display("INFO stall on port %0d: %0d headers in flight, pipe_en low %0d cycles", stalled,
               held.size(), disabled);
      while (sink_stall[stalled] > 0 && !finished) @(posedge clk);
      drain(200000);
      sink_strict[stalled] = 1'b1;

      // every header in flight at the stall left 48 enabled cycles after admission, whole
      foreach (held[i]) begin
        check(held[i].release_cycle - held[i].admit_cycle == longint'(PIPE_DEPTH),
              $sformatf("%s in flight at the stall released %0d enabled cycles after admission",
                        held[i].frame.name(), held[i].release_cycle - held[i].admit_cycle));
        if (held[i].chosen != null && !held[i].chosen.drop)
          check(held[i].delivered,
                $sformatf("%s in flight at the stall left %0d of %0d beats", held[i].frame.name(),
                          held[i].out_cycle.size(), held[i].chosen.beats()));
      end
      axil_read(REG_SWEEP, sweep_after);
      check(sweep_after != sweep_during, "sweep pointer did not move after the stall");
    end
    check(frames_received[0] == sent[0] && frames_received[1] == sent[1],
          $sformatf("received %0d and %0d frames, sent %0d and %0d", frames_received[0],
                    frames_received[1], sent[0], sent[1]));
  endtask

  `include "tb_top_shaping.svh"
  `include "tb_top_control.svh"
  `include "tb_top_throughput.svh"
  `include "tb_top_context.svh"
  `include "tb_top_kinds.svh"
  `include "tb_top_decomp_errors.svh"
  `include "tb_top_throughput_modes.svh"
  `include "tb_top_mixed.svh"
  `include "tb_top_profiles.svh"
  `include "tb_top_crc.svh"
  `include "tb_top_lengths.svh"
  `include "tb_top_reuse.svh"
  `include "tb_top_reset.svh"
  `include "tb_top_back_to_back.svh"
  `include "tb_top_ctxops.svh"
  `include "tb_top_timeouts.svh"
  `include "tb_top_rules.svh"
  `include "tb_top_feedback.svh"
  `include "tb_top_modes.svh"
  `include "tb_top_modes_ack.svh"
  `include "tb_top_modes_window.svh"
  `include "tb_top_long_frames.svh"

  // test selection
  initial begin : main
    // a falling edge before the first clock, so the asynchronous reset acts at once
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    ingress_tvalid = '0;
    ingress_tlast = '0;
    egress_tready = '0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    axil_arvalid = 1'b0;
    axil_bready = 1'b0;
    axil_rready = 1'b0;
    axil_awaddr = '0;
    axil_araddr = '0;
    axil_awprot = '0;
    axil_arprot = '0;
    axil_wdata = '0;
    axil_wstrb = '0;
    for (int p = 0; p < PORTS; p++) begin
      ingress_tdata[p] = '0;
      ingress_tkeep[p] = '0;
      ingress_tuser[p] = '0;
      tx_enable[p] = 1'b0;
      frames_accepted[p] = 0;
      frames_admitted[p] = 0;
      frames_dropped[p] = 0;
      frames_received[p] = 0;
      set_port_traffic(p, 0, 0, 100, 0);
    end
    cycle = 0;
    enabled_cycle = 0;
    errors = 0;
    checks = 0;
    gap_checks = 0;
    serial = 0;
    finished = 1'b0;
    egress_file = 0;
    egress_frames = 0;
    egress_every = 1;
    egress_considered = 0;
    egress_keep_bytes = 1'b1;
    axil_completed = 0;
    axil_state = AXIL_IDLE;
    irq_previous = 1'b0;
    irq_rise_cycle = -1;
    commit_write_cycle = -1;
    commit_crc_only = 1'b0;
    tod_shift = 0;
    egress_bank_written = '{-1, -1};
    feedback_init();

    if (!$value$plusargs("test=%s", test_name)) test_name = "top_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", case_folder)) case_folder = "dv/tests/cases";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 3_000_000;
    if (!$value$plusargs("messages=%d", message_limit)) message_limit = 40;
    trace_keys = $test$plusargs("trace_keys") != 0;
    // +assertions_off runs a test past a firing bound checker, to see what else it finds
    if ($test$plusargs("assertions_off")) $assertoff;
    if ($value$plusargs("egress=%s", egress_path)) begin
      egress_file = $fopen(egress_path, "w");
      if (egress_file == 0) fail($sformatf("cannot write %s", egress_path));
      else $fwrite(egress_file, "# egress frames of %s seed %0d\n", test_name, seed);
    end
    model = new();
    rng = new(longint'(seed));
    clear_run_state();

    if (!known_test(test_name)) begin
      fail($sformatf("unknown test %s", test_name));
      report_and_finish();
    end
    start_block();
    read_power_up_state();
    test_selected = 1'b1;
    wait (test_ended || finished);
    if (!finished) check_counters();
    report_and_finish();
  end

  // Each test body runs from its own initial block. Verilator inlines every task into its caller,
  // and one block holding every test becomes a single C++ function too large to compile in time.
  bit test_selected = 1'b0;
  bit test_ended = 1'b0;

  function automatic bit known_test(string name);
    case (name)
      "top_passthrough_sizes", "top_shaping_lending", "top_backpressure", "top_parse_error",
      "top_reset_midpacket", "top_commit_inflight", "top_random", "top_throughput",
      "top_lending_rate", "top_window_gaps", "top_commit_write_lock", "top_reset_each_port",
      "top_long_stall", "top_ctx_loopback", "top_ctx_both_ports", "top_ctx_sn_wrap",
      "top_ctx_no_room", "top_ctx_refresh_count", "top_ctx_loss_bursts", "top_ctx_repair_last",
      "top_ctx_kinds", "top_ctx_decomp_errors", "top_mixed", "top_mixed_loss",
      "top_profiles", "top_modes", "top_refresh_time", "top_lsb_widths", "top_length_formats",
      "top_crc_widths", "top_crc_commit", "top_offset_change", "top_ts_wide_jump",
      "top_ts_jumps", "top_refresh_commit", "top_decomp_length", "top_decomp_flag",
      "top_decomp_order":
      return 1'b1;
      "top_reset_ctx", "top_learn_reuse", "top_cid_reuse", "top_decomp_back_to_back",
      "top_timeout_bounds", "top_timeout_race", "top_two_timeouts", "top_stash_timeout",
      "top_timeout_queue",
      "top_epoch_wrap":
      return 1'b1;
      "top_ctx_ops", "top_readout_race", "top_full_bucket", "top_counters", "top_fill":
      return 1'b1;
      "top_fb_locations", "top_fb_back_to_back", "top_fb_timeout_race", "top_fb_in_full",
      "top_fb_out_stall", "top_fb_reset", "top_fb_rate":
      return 1'b1;
      "top_modes_loss_o", "top_modes_loss_r", "top_modes_r_changes", "top_modes_o_nack",
      "top_modes_o_repair", "top_modes_r_reuse", "top_modes_stale", "top_modes_r_cut",
      "top_modes_changes", "top_modes_meet", "top_modes_fifos":
      return 1'b1;
      "top_modes_ack_rotate_r", "top_modes_ack_change_r", "top_modes_ack_change_o",
      "top_modes_ack_range_o":
      return 1'b1;
      "top_modes_window_commit", "top_modes_window_r_back":
      return 1'b1;
      "top_long_frames":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

`define PMAP_TOP_TEST(NAME, BODY) \
  initial begin \
    wait (test_selected); \
    if (test_name == NAME) begin \
      BODY(); \
      test_ended = 1'b1; \
    end \
  end

  `PMAP_TOP_TEST("top_passthrough_sizes", test_passthrough_sizes)
  `PMAP_TOP_TEST("top_shaping_lending", test_shaping_lending)
  `PMAP_TOP_TEST("top_backpressure", test_backpressure)
  `PMAP_TOP_TEST("top_parse_error", test_parse_error)
  `PMAP_TOP_TEST("top_reset_midpacket", test_reset_midpacket)
  `PMAP_TOP_TEST("top_commit_inflight", test_commit_inflight)
  `PMAP_TOP_TEST("top_random", test_random)
  `PMAP_TOP_TEST("top_throughput", test_throughput)
  `PMAP_TOP_TEST("top_lending_rate", test_lending_rate)
  `PMAP_TOP_TEST("top_window_gaps", test_window_gaps)
  `PMAP_TOP_TEST("top_commit_write_lock", test_commit_write_lock)
  `PMAP_TOP_TEST("top_reset_each_port", test_reset_each_port)
  `PMAP_TOP_TEST("top_long_stall", test_long_stall)
  `PMAP_TOP_TEST("top_ctx_loopback", test_ctx_loopback)
  `PMAP_TOP_TEST("top_ctx_both_ports", test_ctx_both_ports)
  `PMAP_TOP_TEST("top_ctx_sn_wrap", test_ctx_sn_wrap)
  `PMAP_TOP_TEST("top_ctx_no_room", test_ctx_no_room)
  `PMAP_TOP_TEST("top_ctx_refresh_count", test_ctx_refresh_count)
  `PMAP_TOP_TEST("top_ctx_loss_bursts", test_ctx_loss_bursts)
  `PMAP_TOP_TEST("top_ctx_repair_last", test_ctx_repair_last)
  `PMAP_TOP_TEST("top_ctx_kinds", test_ctx_kinds)
  `PMAP_TOP_TEST("top_ctx_decomp_errors", test_ctx_decomp_errors)
  `PMAP_TOP_TEST("top_mixed", test_mixed)
  `PMAP_TOP_TEST("top_mixed_loss", test_mixed_loss)
  `PMAP_TOP_TEST("top_profiles", test_profiles)
  `PMAP_TOP_TEST("top_modes", test_modes)
  `PMAP_TOP_TEST("top_refresh_time", test_refresh_time)
  `PMAP_TOP_TEST("top_lsb_widths", test_lsb_widths)
  `PMAP_TOP_TEST("top_length_formats", test_length_formats)
  `PMAP_TOP_TEST("top_crc_widths", test_crc_widths)
  `PMAP_TOP_TEST("top_crc_commit", test_crc_commit)
  `PMAP_TOP_TEST("top_offset_change", test_offset_change)
  `PMAP_TOP_TEST("top_reset_ctx", test_reset_ctx)
  `PMAP_TOP_TEST("top_learn_reuse", test_learn_reuse)
  `PMAP_TOP_TEST("top_cid_reuse", test_cid_reuse)
  `PMAP_TOP_TEST("top_decomp_back_to_back", test_decomp_back_to_back)
  `PMAP_TOP_TEST("top_ctx_ops", test_ctx_ops)
  `PMAP_TOP_TEST("top_readout_race", test_readout_race)
  `PMAP_TOP_TEST("top_full_bucket", test_full_bucket)
  `PMAP_TOP_TEST("top_counters", test_counters)
  `PMAP_TOP_TEST("top_fill", test_fill)
  `PMAP_TOP_TEST("top_ts_wide_jump", test_ts_wide_jump)
  `PMAP_TOP_TEST("top_ts_jumps", test_ts_jumps)
  `PMAP_TOP_TEST("top_refresh_commit", test_refresh_commit)
  `PMAP_TOP_TEST("top_decomp_length", test_decomp_length)
  `PMAP_TOP_TEST("top_decomp_flag", test_decomp_flag)
  `PMAP_TOP_TEST("top_decomp_order", test_decomp_order)
  `PMAP_TOP_TEST("top_timeout_bounds", test_timeout_bounds)
  `PMAP_TOP_TEST("top_timeout_race", test_timeout_race)
  `PMAP_TOP_TEST("top_two_timeouts", test_two_timeouts)
  `PMAP_TOP_TEST("top_stash_timeout", test_stash_timeout)
  `PMAP_TOP_TEST("top_timeout_queue", test_timeout_queue)
  `PMAP_TOP_TEST("top_epoch_wrap", test_epoch_wrap)
  `PMAP_TOP_TEST("top_fb_locations", test_fb_locations)
  `PMAP_TOP_TEST("top_fb_back_to_back", test_fb_back_to_back)
  `PMAP_TOP_TEST("top_fb_timeout_race", test_fb_timeout_race)
  `PMAP_TOP_TEST("top_fb_in_full", test_fb_in_full)
  `PMAP_TOP_TEST("top_fb_out_stall", test_fb_out_stall)
  `PMAP_TOP_TEST("top_fb_reset", test_fb_reset)
  `PMAP_TOP_TEST("top_fb_rate", test_fb_rate)
  `PMAP_TOP_TEST("top_modes_loss_o", test_modes_loss_o)
  `PMAP_TOP_TEST("top_modes_loss_r", test_modes_loss_r)
  `PMAP_TOP_TEST("top_modes_r_changes", test_modes_r_changes)
  `PMAP_TOP_TEST("top_modes_o_nack", test_modes_o_nack)
  `PMAP_TOP_TEST("top_modes_o_repair", test_modes_o_repair)
  `PMAP_TOP_TEST("top_modes_r_reuse", test_modes_r_reuse)
  `PMAP_TOP_TEST("top_modes_stale", test_modes_stale)
  `PMAP_TOP_TEST("top_modes_r_cut", test_modes_r_cut)
  `PMAP_TOP_TEST("top_modes_changes", test_modes_changes)
  `PMAP_TOP_TEST("top_modes_meet", test_modes_meet)
  `PMAP_TOP_TEST("top_modes_fifos", test_modes_fifos)
  `PMAP_TOP_TEST("top_modes_ack_rotate_r", test_modes_ack_rotate_r)
  `PMAP_TOP_TEST("top_modes_ack_change_r", test_modes_ack_change_r)
  `PMAP_TOP_TEST("top_modes_ack_change_o", test_modes_ack_change_o)
  `PMAP_TOP_TEST("top_modes_ack_range_o", test_modes_ack_range_o)
  `PMAP_TOP_TEST("top_modes_window_commit", test_modes_window_commit)
  `PMAP_TOP_TEST("top_modes_window_r_back", test_modes_window_r_back)
  `PMAP_TOP_TEST("top_long_frames", test_long_frames)

`undef PMAP_TOP_TEST

  // time of day runs on, and a test may move it
  assign tod = 64'h0123_4567_0000_0000 + 64'(cycle) + 64'(tod_shift);

  // parser programme: a strict IP and UDP walk from state 0, an IP walk with optional UDP from
  // state 5; RTP is recognised by its version bits behind UDP
  localparam int unsigned PARSE_START_STRICT = 0;
  localparam int unsigned PARSE_STATE_STRICT_IPV4 = 1;
  localparam int unsigned PARSE_STATE_STRICT_IPV6 = 2;
  localparam int unsigned PARSE_STATE_STRICT_UDP = 3;
  localparam int unsigned PARSE_START_IP_ONLY = 5;
  localparam int unsigned PARSE_STATE_IP_ONLY_IPV4 = 6;
  localparam int unsigned PARSE_STATE_IP_ONLY_IPV6 = 7;
  localparam int unsigned PARSE_END = 32'(PARSER_STATE_DONE);

  function automatic parser_entry_t parser_rule(bit valid, int unsigned state, logic [15:0] lookahead,
                                                logic [15:0] lookahead_mask, layer_e layer,
                                                len_mode_e length_mode, int unsigned fixed_length,
                                                int unsigned next_state,
                                                int unsigned lookahead_offset);
    parser_entry_t entry;
    entry = '0;
    entry.valid = valid;
    entry.key.state = PARSER_STATE_W'(state);
    entry.key.lookahead = lookahead;
    entry.mask.state = '1;
    entry.mask.lookahead = lookahead_mask;
    entry.action.layer = layer;
    entry.action.length_mode = length_mode;
    entry.action.fixed_length = 8'(fixed_length);
    entry.action.length_offset = '0;
    entry.action.next_state = PARSER_STATE_W'(next_state);
    entry.action.lookahead_offset = 6'(lookahead_offset);
    entry.action.done = next_state == PARSE_END;
    return entry;
  endfunction

  task automatic program_parser();
    parser_entry_t rules[$];
    rules.push_back(parser_rule(1'b1, PARSE_START_STRICT, 16'h4000, 16'hF000, LAYER_IPV4, LEN_IHL,
                                  0, PARSE_STATE_STRICT_IPV4, 8));
    rules.push_back(parser_rule(1'b1, PARSE_START_STRICT, 16'h6000, 16'hF000, LAYER_IPV6,
                                  LEN_FIXED, 40, PARSE_STATE_STRICT_IPV6, 6));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_STRICT_IPV4, 16'h0011, 16'h00FF, LAYER_UDP,
                                  LEN_FIXED, 8, PARSE_STATE_STRICT_UDP, 8));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_STRICT_IPV6, 16'h1100, 16'hFF00, LAYER_UDP,
                                  LEN_FIXED, 8, PARSE_STATE_STRICT_UDP, 8));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_STRICT_UDP, 16'h8000, 16'hC000, LAYER_RTP,
                                  LEN_FIXED, 12, PARSE_END, 0));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_STRICT_UDP, 16'h0000, 16'h0000, LAYER_NONE,
                                  LEN_FIXED, 0, PARSE_END, 0));
    rules.push_back(parser_rule(1'b1, PARSE_START_IP_ONLY, 16'h4000, 16'hF000, LAYER_IPV4,
                                  LEN_IHL, 0, PARSE_STATE_IP_ONLY_IPV4, 8));
    rules.push_back(parser_rule(1'b1, PARSE_START_IP_ONLY, 16'h6000, 16'hF000, LAYER_IPV6,
                                  LEN_FIXED, 40, PARSE_STATE_IP_ONLY_IPV6, 6));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_IP_ONLY_IPV4, 16'h0011, 16'h00FF, LAYER_UDP,
                                  LEN_FIXED, 8, PARSE_END, 0));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_IP_ONLY_IPV4, 16'h0000, 16'h0000, LAYER_NONE,
                                  LEN_FIXED, 0, PARSE_END, 0));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_IP_ONLY_IPV6, 16'h1100, 16'hFF00, LAYER_UDP,
                                  LEN_FIXED, 8, PARSE_END, 0));
    rules.push_back(parser_rule(1'b1, PARSE_STATE_IP_ONLY_IPV6, 16'h0000, 16'h0000, LAYER_NONE,
                                  LEN_FIXED, 0, PARSE_END, 0));
    // an invalid entry that would accept anything in the strict start state
    rules.push_back(parser_rule(1'b0, PARSE_START_STRICT, 16'h0000, 16'h0000, LAYER_NONE,
                                  LEN_FIXED, 0, PARSE_END, 0));
    foreach (rules[i]) write_parser_entry(i, rules[i]);
  endtask
