  // first cycle each ingress port is ready after the last reset release
  longint reset_release_cycle = -1;
  longint reset_first_ready[PORTS];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin : reset_ready_watch
    if (rst_n && reset_release_cycle >= 0)
      for (int p = 0; p < PORTS; p++)
        if (reset_first_ready[p] < 0 && ingress_tready[p]) reset_first_ready[p] = cycle;
  end

  // wait until a port is in the middle of a long frame with headers in flight
  task automatic wait_mid_frame(int port, int beat);
    longint start;
    start = cycle;
    while (!(tx_frame[port] != null && tx_beat[port] == beat && tx_frame[port].beats() > beat + 1 &&
             ingress_tvalid[port] && in_flight.size() >= 2) && !finished) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf("port %0d never reached beat %0d of a long frame", port, beat));
        return;
      end
    end
  endtask

  // Reset between edges with frames cut on both ports, then a read of EPOCH and a frame on each
  // port presented from the release on. The frames are tracked as context packets and withheld
  // from the far end.
  task automatic reset_with_traffic(pmap_frame after[PORTS]);
    logic [31:0] value;
    $display("INFO reset: %0d headers in flight, port 0 at beat %0d, port 1 at beat %0d",
             in_flight.size(), tx_beat[0], tx_beat[1]);
    #0.3;
    rst_n = 1'b0;
    model.reset();
    clear_run_state();
    ctx_clear();
    repeat (4) @(posedge clk);
    #0.6;
    for (int p = 0; p < PORTS; p++) begin
      beat_t first_beat;
      ctx_packet packet;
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
      packet = new(after[p], after[p]);
      packet.index = -2 - p;
      ctx_withhold[packet.index] = 1'b1;
      ctx_waiting[p].push_back(packet);
      reset_first_ready[p] = -1;
    end
    axil_started = cycle;
    axil_current.write = 1'b0;
    axil_current.address = REG_EPOCH;
    axil_current.data = '0;
    axil_araddr = REG_EPOCH;
    axil_arvalid = 1'b1;
    axil_state = AXIL_READ;
    rst_n = 1'b1;
    reset_release_cycle = cycle;

    // the internal reset ends on the second edge after release and the read goes in the next
    begin
      int done;
      done = axil_completed;
      while (axil_completed == done && !finished) @(posedge clk);
    end
    check(axil_result_resp == RESP_OKAY && axil_result_data == 32'h0,
          $sformatf("EPOCH read presented at reset release returned %08h resp %02b",
                    axil_result_data, axil_result_resp));
    check(axil_accept_cycle - reset_release_cycle == 3,
          $sformatf("EPOCH read presented at reset release accepted on edge %0d after it, expected 3",
                    axil_accept_cycle - reset_release_cycle));
  endtask

  // Contexts learned on both ports and at the far end, then reset in mid-frame. A context insert
  // issued during the post-reset clear waits for it, and every flow starts again with an IR.
  task automatic test_reset_ctx();
    pmap_frame both[$];
    pmap_frame voice[$];
    pmap_frame after[PORTS];
    ctx_packet earlier[$];
    ctx_packet later[$];
    ctx_packet stale;
    ctx_packet stale_peer;
    pmap_model_fields_pkg::key_word_t saved_key;
    int saved_id;
    int flows;
    bit started[logic [31:0]];
    logic [31:0] value;
    logic [31:0] learned[PORTS];

    ctx_start("ctx_both_ports", both);
    load_case("ctx_voice", voice);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 75 + rng.below(20), 6);

    // contexts learned from both ports and by the far end
    for (int i = 0; i < 40; i++) earlier.push_back(ctx_send(both[i], both[i]));
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(earlier));
    ctx_feed_in_order();
    void'(ctx_check_loopback());
    stale = null;
    foreach (earlier[i])
      if (earlier[i].delivered && earlier[i].packet_type() == int'(PMAP_PACKET_COMPRESSED))
        stale = earlier[i];
    saved_id = int'(earlier[0].meta.ctx_id);
    context_readout(32'(saved_id), saved_key);

    // long compressed frames on both ports, cut by the reset
    for (int i = 0; i < 120; i++)
      void'(ctx_send(clone_frame(voice[i], i % 2, CARRIER_COMPRESS, 0), voice[i]));
    wait_mid_frame(0, 2);
    after[0] = both[40];
    after[1] = both[41];
    reset_with_traffic(after);

    // a profile, a commit and an insert while the clear runs
    axil_write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_DONE_BIT);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_VOICE * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(context_profile(PROFILE_VOICE))));
    commit_tables();
    for (int w = 0; w < int'(CTX_KEY_WORDS); w++)
      axil_write(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), saved_key[32*w+:32]);
    axil_write(REG_CTX_CMD, CTX_OP_INSERT);
    axil_read(REG_STATUS, value);
    check(!value[STATUS_INIT_DONE_BIT] && value[STATUS_CTX_BUSY_BIT],
          $sformatf("STATUS %08h after an insert issued %0d cycles after reset, expected the clear running and the insert waiting",
                    value, cycle - reset_release_cycle));
    axil_read(REG_CTX_STATUS, value);
    check(value[0] && !value[CTX_STATUS_DONE_BIT],
          $sformatf("CTX_STATUS %08h during the clear, expected busy", value));
    wait_init_done();
    check_sweep();
    wait_context_operation();
    axil_read(REG_CTX_STATUS, value);
    check(!value[0] && value[CTX_STATUS_DONE_BIT] && !value[2],
          $sformatf("CTX_STATUS %08h after the insert, expected done", value));

    // the frames presented at release waited for the clear and passed on the disabled carrier
    drain(100000);
    for (int p = 0; p < PORTS; p++)
      check(reset_first_ready[p] >= 0 &&
            reset_first_ready[p] - reset_release_cycle >= longint'(CLEAR_CYCLES),
            $sformatf("s%0d_axis_tready rose %0d cycles after reset, before the %0d-cycle clear", p,
                      reset_first_ready[p] - reset_release_cycle, CLEAR_CYCLES));
    foreach (ctx_order[i])
      check(ctx_order[i].delivered && ctx_order[i].meta.reason == REASON_PASS_CONFIG &&
            ctx_order[i].same_as_original(),
            $sformatf("%s presented at reset release left with reason %s", ctx_order[i].name(),
                      ctx_order[i].meta.reason.name()));

    // the inserted entry is read back where the model placed it
    context_readout(32'(saved_id), saved_key);

    program_defaults();
    program_context();

    // a compressed packet of a context from before the reset finds none at the far end
    if (stale == null) begin
      fail("no compressed packet before the reset");
      return;
    end
    begin
      pmap_frame frame;
      byte unsigned data[];
      data = new[stale.out.size()];
      foreach (stale.out[i]) data[i] = stale.out[i];
      frame = new(1, CARRIER_DECOMPRESS, 1'b1, 0, data, stale.original.case_name,
                  stale.original.case_index);
      stale_peer = ctx_send(frame, stale.original);
    end
    drain(100000);
    check(stale_peer.released && stale_peer.dropped,
          $sformatf("%s from before the reset was not dropped at the far end", stale.name()));
    read_port_counter(1, CNT_DROP_NO_CTX, value);
    check(value == 32'd1, $sformatf("CNT_DROP_NO_CTX %0d on port 1, expected 1", value));

    // every flow starts again with an IR; only the inserted one does not learn
    for (int i = 42; i < both.size(); i++) later.push_back(ctx_send(both[i], both[i]));
    for (int i = 120; i < 240 && i < voice.size(); i++)
      later.push_back(ctx_send(clone_frame(voice[i], i % 2, CARRIER_COMPRESS, 0), voice[i]));
    drain(400000);
    void'(ctx_check_compressed(later));
    flows = 0;
    foreach (later[i]) begin
      logic [31:0] flow;
      flow = rtp_ssrc(later[i].original);
      if (started.exists(flow)) continue;
      started[flow] = 1'b1;
      flows++;
      check(later[i].delivered && later[i].packet_type() == int'(PMAP_PACKET_IR),
            $sformatf("%s is the first packet of its flow after reset and left as type %0d",
                      later[i].name(), later[i].packet_type()));
    end
    for (int p = 0; p < PORTS; p++) read_port_counter(p, CNT_LEARN, learned[p]);
    check(learned[0] + learned[1] == 32'(flows - 1),
          $sformatf("CNT_LEARN %0d and %0d after reset for %0d flows, one of them inserted",
                    learned[0], learned[1], flows));
    $display("INFO reset: %0d flows after reset, %0d learned by packets", flows,
             learned[0] + learned[1]);

    ctx_feed_in_order();
    void'(ctx_check_loopback());
  endtask
