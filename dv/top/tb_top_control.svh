  // reset in mid-packet on one port, then a control access and a frame in the first cycle after it;
  // a port whose after frame is null stays idle
  task automatic reset_mid_packet(int port, int beat, pmap_frame after[PORTS],
                                  bit access_write = 1'b0);
    longint released;
    longint first_ready[PORTS];
    logic [31:0] value;
    longint start;

    start = cycle;
    while (!(tx_frame[port] != null && tx_beat[port] == beat && ingress_tvalid[port]) && !finished)
    begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf("port %0d never reached beat %0d of a frame (frame %0d beat %0d queue %0d)",
                       port, beat, tx_frame[port] != null, tx_beat[port], tx_queue[port].size()));
        return;
      end
    end

    // assert between edges, hold, and release with the next accesses already presented
    $display("INFO reset at port %0d beat %0d: %0d headers in flight, egress mid-frame %0d/%0d", port,
             beat, in_flight.size(), egress_queue[0].size() != 0 && egress_queue[0][0].out_beats > 0,
             egress_queue[1].size() != 0 && egress_queue[1][0].out_beats > 0);
    #0.3;
    rst_n = 1'b0;
    model.reset();
    clear_run_state();
    repeat (4) @(posedge clk);
    #0.6;
    for (int p = 0; p < PORTS; p++) begin
      beat_t first_beat;
      if (after[p] == null) continue;
      tx_frame[p] = after[p];
      tx_frame[p].serial = serial++;
      tx_frame[p].tod_stamp = {rng.next(), rng.next()};
      tx_beat[p] = 0;
      tx_idle[p] = 0;
      first_beat = after[p].beat(0);
      ingress_tvalid[p] = 1'b1;
      ingress_tdata[p] = first_beat.data;
      ingress_tkeep[p] = first_beat.keep;
      ingress_tlast[p] = first_beat.last;
      ingress_tuser[p] = after[p].user();
    end
    axil_started = cycle;
    if (access_write) begin
      axil_current.write = 1'b1;
      axil_current.address = REG_CTRL;
      axil_current.data = 32'h3C5A_96E1;
      axil_current.strobe = 4'hF;
      void'(model.write_register(REG_CTRL, axil_current.data));
      axil_awaddr = REG_CTRL;
      axil_awvalid = 1'b1;
      axil_wdata = axil_current.data;
      axil_wstrb = 4'hF;
      axil_wvalid = 1'b1;
      axil_address_done = 1'b0;
      axil_data_done = 1'b0;
      axil_state = AXIL_WRITE;
    end else begin
      axil_current.write = 1'b0;
      axil_current.address = REG_ID;
      axil_current.data = '0;
      axil_araddr = REG_ID;
      axil_arvalid = 1'b1;
      axil_state = AXIL_READ;
    end
    rst_n = 1'b1;
    released = cycle;

    // the access that was presented at release
    begin
      int done;
      done = axil_completed;
      while (axil_completed == done && !finished) @(posedge clk);
      if (access_write)
        check(axil_result_resp == RESP_OKAY,
              $sformatf("REG_CTRL write presented at reset release answered %02b", axil_result_resp));
      else
        check(axil_result_resp == RESP_OKAY && axil_result_data == ID_VALUE,
              $sformatf("REG_ID read presented at reset release returned %08h resp %02b",
                        axil_result_data, axil_result_resp));
      // the internal reset ends on the second edge after release; the access goes in the next
      check(axil_accept_cycle - released == 3,
            $sformatf("%s presented at reset release accepted on edge %0d after it, expected 3",
                      access_write ? "REG_CTRL write" : "REG_ID read", axil_accept_cycle - released));
    end
    if (access_write) axil_read(REG_CTRL, value);
    axil_write(REG_CTRL, 32'hA5C3_0F96);
    axil_read(REG_CTRL, value);
    axil_read(REG_STATUS, value);
    check(value[STATUS_INIT_DONE_BIT] == 1'b0,
          $sformatf("STATUS.init_done set %0d cycles after reset", cycle - released));

    // no ingress beat before the key table has been cleared
    for (int p = 0; p < PORTS; p++) first_ready[p] = -1;
    start = cycle;
    while ((first_ready[0] < 0 || first_ready[1] < 0) && !finished) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++)
        if (first_ready[p] < 0 && ingress_tready[p]) first_ready[p] = cycle;
      if (cycle - start > longint'(4 * CLEAR_CYCLES)) begin
        fail("ingress tready never rose after reset");
        break;
      end
    end
    for (int p = 0; p < PORTS; p++)
      check(first_ready[p] - released >= longint'(CLEAR_CYCLES),
            $sformatf("s%0d_axis_tready rose %0d cycles after reset, before the %0d-cycle clear",
                      p, first_ready[p] - released, CLEAR_CYCLES));
    wait_init_done();
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
  endtask

  task automatic test_reset_midpacket();
    pmap_frame sizes[$];
    pmap_frame after[PORTS];
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);

    // port 0 inside its header window, port 1 in the payload of a long frame
    for (int round = 0; round < PORTS; round++) begin
      for (int i = 0; i < 40; i++) begin
        tx_queue[0].push_back(clone_frame(sizes[2 * (900 + 13 * i)], 0, CARRIER_PASS_PORT0, 0));
        tx_queue[1].push_back(clone_frame(sizes[2 * (700 + 17 * i)], 1, CARRIER_PASS_PORT1, 0));
      end
      tx_enable = '{1'b1, 1'b1};
      wait_cycles(150);
      for (int p = 0; p < PORTS; p++)
        after[p] = clone_frame(sizes[2 * (5 + 60 * p + 30 * round)], p, CARRIER_PASS_PORT0 + p, 0);
      reset_mid_packet(round, round == 0 ? 1 : 9, after);
      program_defaults();
    end

    for (int i = 0; i < 20; i++) begin
      tx_queue[0].push_back(clone_frame(sizes[2 * (10 * i)], 0, CARRIER_PASS_PORT0, 0));
      tx_queue[1].push_back(clone_frame(sizes[2 * (10 * i + 3)], 1, CARRIER_PASS_PORT1, 0));
    end
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
  endtask

  // strobes, alignment, unmapped and read-only addresses, and the bits a table word holds
  task automatic check_register_rules();
    logic [31:0] value;
    axil_write(REG_CTRL, 32'h1234_5678);
    axil_write(REG_CTRL, 32'hAABB_CCDD, 4'b0101);
    axil_read(REG_CTRL, value);
    axil_write(REG_ID, 32'hFFFF_FFFF);
    axil_read(REG_ID, value);
    axil_read(REG_VERSION, value);
    axil_read(REG_COMMIT, value);
    axil_read(REG_ID + AXIL_ADDR_W'(2), value);
    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(1), 32'h1);
    axil_read(16'h0030, value);
    axil_write(16'h0030, 32'h1);
    axil_read(16'h6000, value);
    axil_read(16'hFFFC, value);

    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * 200), 32'hFFFF_FFFF);
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * 200), value);
    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * 200), 32'h0);
    for (int w = 0; w < PARSER_ENTRY_WORDS; w++) begin
      logic [AXIL_ADDR_W-1:0] address;
      address = REG_PARSER_BASE + AXIL_ADDR_W'(PARSER_STRIDE * (PARSER_ENTRIES - 1) + 4 * w);
      axil_write(address, 32'hFFFF_FFFF);
      axil_read(address, value);
      axil_write(address, 32'h0);
    end
    for (int w = 0; w < CLASS_ENTRY_WORDS; w++) begin
      logic [AXIL_ADDR_W-1:0] address;
      address = REG_CLASS_BASE + AXIL_ADDR_W'(CLASS_STRIDE * (CLASS_ENTRIES - 2) + 4 * w);
      axil_write(address, 32'hFFFF_FFFF);
      axil_read(address, value);
      axil_write(address, 32'h0);
    end
    for (int w = 0; w < PROFILE_WORDS; w++) begin
      logic [AXIL_ADDR_W-1:0] address;
      address = REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_STRIDE * (PROFILES - 1) + 4 * w);
      axil_write(address, 32'hC3A5_5A3C ^ 32'(w));
      axil_read(address, value);
      axil_write(address, 32'h0);
    end
    axil_write(REG_CRC_BASE + AXIL_ADDR_W'(CRC_STRIDE * (CRC_WIDTHS - 1) + 4 * (CRC_REG_WORDS - 1)),
               32'hFFFF_FFFF);
    axil_read(REG_CRC_BASE + AXIL_ADDR_W'(CRC_STRIDE * (CRC_WIDTHS - 1) + 4 * (CRC_REG_WORDS - 1)),
              value);
    axil_write(REG_CRC_BASE + AXIL_ADDR_W'(CRC_STRIDE * (CRC_WIDTHS - 1) + 4 * (CRC_REG_WORDS - 1)),
               32'h0);
    axil_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    axil_read(REG_IRQ_ENABLE, value);
    axil_write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_DONE_BIT);
  endtask

  // commit under traffic: old bank before the flip, new bank after it, shadow locked between
  task automatic test_commit_inflight();
    pmap_frame frames[$];
    logic [31:0] status;
    longint start;
    int old_count;
    int new_count;
    int window_frames;
    check_register_rules();
    load_case("commit_flow", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);

    // the shadow holds a copy of the live tables; only the commit carrier changes
    write_carrier(CARRIER_COMMIT, carrier_word(1'b1, MODE_COMPRESS, 6, PARSE_START_STRICT, 0));

    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    while (frames_admitted[0] + frames_admitted[1] < 80 && !finished) @(posedge clk);

    axil_write_expect(REG_COMMIT, 32'h1, RESP_OKAY);
    model.commit_request();

    // every table and a second commit are refused until commit_done
    axil_write(REG_COMMIT, 32'h1);
    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * 9), carrier_word(1'b1, MODE_PASS, 0, 0, 0));
    axil_write(REG_PARSER_BASE + AXIL_ADDR_W'(PARSER_STRIDE * (PARSER_ENTRIES - 1)), 32'h1);
    axil_write(REG_CLASS_BASE + AXIL_ADDR_W'(CLASS_STRIDE * 8), 32'h1);
    axil_write(REG_CRC_BASE, 32'h1);
    axil_read(REG_STATUS, status);
    if (!irq)
      check(status[STATUS_SHADOW_LOCKED_BIT] == 1'b1,
            $sformatf("STATUS %08h during commit: shadow not locked", status));

    start = cycle;
    while (!irq && !finished) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("commit_done interrupt never rose under traffic");
        break;
      end
    end
    model.commit_flip();
    model.commit_done();
    commit_window = 1'b0;
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE_BIT);

    // writable again, and the shadow now holds the new live entry
    axil_write(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * 9), carrier_word(1'b1, MODE_PASS, 0, 0, 0));
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_COMMIT), status);
    axil_read(REG_STATUS, status);
    check(status[STATUS_ACTIVE_BANK_BIT] == model.bank_active[0],
          $sformatf("STATUS.active_bank %0b after commit", status[STATUS_ACTIVE_BANK_BIT]));
    drain(200000);

    // the flip lies between the commit write and 49 enabled cycles before commit_done
    old_count = 0;
    new_count = 0;
    window_frames = ambiguous_log.size();
    foreach (ambiguous_log[i]) begin
      pmap_flight flight;
      bit used_new;
      flight = ambiguous_log[i];
      used_new = flight.chosen.bank != flight.old_bank;
      if (used_new) new_count++;
      else old_count++;
      check(!(used_new && flight.admit_cycle < commit_write_cycle),
            $sformatf("%s admitted before the commit write used the new bank", flight.frame.name()));
      check(!(!used_new && flight.admit_cycle >= irq_rise_cycle - longint'(PIPE_DEPTH) - 1),
            $sformatf("%s admitted %0d cycles before commit_done used the old bank",
                      flight.frame.name(), irq_rise_cycle - flight.admit_cycle));
    end
    $display("INFO commit: write at enabled cycle %0d, commit_done at %0d, %0d frames in the window (%0d old, %0d new)",
             commit_write_cycle, irq_rise_cycle, window_frames, old_count, new_count);
    check(new_count > 0 || window_frames == 0,
          "no frame in the commit window saw the new bank");
  endtask

  // reset while only one port is inside a frame, each port in turn, beyond and inside the window
  task automatic test_reset_each_port();
    pmap_frame sizes[$];
    pmap_frame after[PORTS];
    int port;
    int beat;
    load_case("passthrough_sizes", sizes);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);

    for (int round = 0; round < 2 * PORTS; round++) begin
      port = round % PORTS;
      beat = round < PORTS ? 9 : 1;
      for (int i = 0; i < 30; i++)
        tx_queue[port].push_back(clone_frame(sizes[2 * (700 + 19 * i)], port,
                                             CARRIER_PASS_PORT0 + port, 0));
      tx_enable = '{1'b1, 1'b1};
      wait_cycles(150);
      check(tx_frame[1-port] == null && admit_pending[1-port].size() == 0 &&
            egress_queue[1-port].size() == 0,
            $sformatf("port %0d not idle when port %0d is reset in mid-frame", 1 - port, port));
      after[port] = clone_frame(sizes[2 * (3 + 50 * round)], port, CARRIER_PASS_PORT0 + port, 0);
      after[1-port] = null;
      reset_mid_packet(port, beat, after, round[0]);

      // the reset forgot every frame before it; only the frame presented at release came through
      check(admitted[port].size() == 1 && admitted[1-port].size() == 0,
            $sformatf("after the reset of port %0d alone: %0d and %0d frames admitted", port,
                      admitted[0].size(), admitted[1].size()));
      if (admitted[port].size() != 0)
        check(admitted[port][0].frame == after[port] && admitted[port][0].delivered,
              $sformatf("port %0d: %s admitted after the reset, delivered %0b", port,
                        admitted[port][0].frame.name(), admitted[port][0].delivered));
      program_defaults();
      for (int p = 0; p < PORTS; p++) frames_received[p] = 0;
    end

    // both ports carry on
    for (int i = 0; i < 20; i++) begin
      tx_queue[0].push_back(clone_frame(sizes[2 * (10 * i)], 0, CARRIER_PASS_PORT0, 0));
      tx_queue[1].push_back(clone_frame(sizes[2 * (10 * i + 7)], 1, CARRIER_PASS_PORT1, 0));
    end
    tx_enable = '{1'b1, 1'b1};
    drain(100000);
    check(frames_received[0] == 20 && frames_received[1] == 20,
          $sformatf("received %0d and %0d frames after the resets, expected 20 on each port",
                    frames_received[0], frames_received[1]));
  endtask

  // carriers the write-lock test edits; both are unused by the default programme
  localparam int unsigned CARRIER_EDIT = 9;
  localparam int unsigned CARRIER_REFUSED = 10;

  // a table write inside the commit's locked window is refused, one after the copy survives the
  // next commit and steers packets
  task automatic test_commit_write_lock();
    pmap_frame frames[$];
    pmap_frame probes[$];
    logic [31:0] status;
    logic [31:0] edit_word;
    longint start;
    int edit_drops;
    int refused_passes;
    load_case("commit_flow", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    edit_word = carrier_word(1'b1, MODE_COMPRESS, 1, PARSE_START_STRICT, 0);

    // background traffic on the commit carrier, whose entry is the same in both banks
    queue_frames(frames);
    tx_enable = '{1'b1, 1'b1};
    while (frames_admitted[0] + frames_admitted[1] < 40 && !finished) @(posedge clk);

    // first commit, and a write while the shadow is locked
    axil_write_expect(REG_COMMIT, 32'h1, RESP_OKAY);
    model.commit_request();
    axil_write_expect(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_REFUSED), edit_word, RESP_SLVERR);
    axil_read(REG_STATUS, status);
    check(!irq && status[STATUS_SHADOW_LOCKED_BIT] == 1'b1,
          $sformatf("STATUS %08h after the refused write: the commit window had already closed",
                    status));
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

    // first access after commit_done: the edit goes into the fresh copy
    write_carrier(CARRIER_EDIT, edit_word);
    axil_write(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE_BIT);
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_EDIT), status);
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_REFUSED), status);

    // second commit makes the edit live; its copy keeps it in the shadow too
    commit_tables();
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_EDIT), status);
    check(status == edit_word,
          $sformatf("carrier %0d reads %08h after the second commit, written %08h", CARRIER_EDIT,
                    status, edit_word));
    axil_read(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_REFUSED), status);
    check(status == 32'h0,
          $sformatf("carrier %0d reads %08h, its write was refused", CARRIER_REFUSED, status));
    drain(200000);

    // frames with a bad version nibble: dropped where the edit is live, passed where it was refused
    foreach (frames[i]) begin
      if (i % 2 == 0) continue;
      probes.push_back(clone_frame(frames[i], frames[i].port, CARRIER_EDIT, 0));
      probes.push_back(clone_frame(frames[i], frames[i].port, CARRIER_REFUSED, 0));
    end
    for (int p = 0; p < PORTS; p++) admitted[p].delete();
    queue_frames(probes);
    drain(200000);
    edit_drops = 0;
    refused_passes = 0;
    for (int p = 0; p < PORTS; p++)
      foreach (admitted[p][i]) begin
        pmap_flight flight;
        flight = admitted[p][i];
        if (flight.chosen == null) continue;
        if (flight.frame.carrier == CARRIER_EDIT && flight.chosen.drop &&
            flight.chosen.meta.reason == REASON_DROP_PARSE)
          edit_drops++;
        if (flight.frame.carrier == CARRIER_REFUSED && !flight.chosen.drop &&
            flight.chosen.meta.reason == REASON_PASS_CONFIG)
          refused_passes++;
      end
    check(2 * edit_drops == probes.size() && 2 * refused_passes == probes.size(),
          $sformatf("%0d probes: %0d dropped on the edited carrier, %0d passed on the refused one",
                    probes.size(), edit_drops, refused_passes));
    $display("INFO commit write lock: %0d probe frames, %0d dropped by the edit, %0d passed",
             probes.size(), edit_drops, refused_passes);
  endtask
