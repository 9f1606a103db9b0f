  // key word of a compressing IPv4/UDP/RTP frame, as the lookup builds it
  function automatic pmap_model_fields_pkg::key_word_t reuse_key(pmap_frame frame,
                                                                  int unsigned profile);
    pmap_model_fields_pkg::fields_t fields;
    int at;
    fields = '{default: '0};
    at = ip_header_bytes(frame);
    fields.kind = pmap_model_fields_pkg::KIND_RTP;
    fields.protocol = frame.data[9];
    fields.src_addr = 128'({frame_word(frame, 12), frame_word(frame, 14)});
    fields.dst_addr = 128'({frame_word(frame, 16), frame_word(frame, 18)});
    fields.src_port = frame_word(frame, at);
    fields.dst_port = frame_word(frame, at + 2);
    fields.ssrc = rtp_ssrc(frame);
    return pmap_model_fields_pkg::key_of(fields, MODE_COMPRESS, int'(profile), int'(frame.carrier),
                                         '0);
  endfunction

  localparam logic [31:0] CTX_OP_INSERT = 32'd1;
  localparam logic [31:0] CTX_OP_DELETE = 32'd2;
  localparam logic [31:0] CTX_OP_READOUT = 32'd3;

  task automatic context_command(logic [31:0] operation);
    axil_write(REG_CTX_CMD, operation);
    wait_context_operation();
  endtask

  // readout of one context; the key words land in CTX_KEY, ready for a delete
  task automatic context_readout(int unsigned id, output pmap_model_fields_pkg::key_word_t key);
    logic [31:0] word;
    axil_write(REG_CTX_ID, 32'(id));
    context_command(CTX_OP_READOUT);
    for (int w = 0; w < int'(CTX_KEY_WORDS); w++) begin
      axil_read(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w), word);
      key[32*w+:32] = word;
    end
  endtask

  // the packets of one flow, split from a case by SSRC in case order
  function automatic void split_flows(pmap_frame frames[$], ref pmap_frame flows[$][$]);
    logic [31:0] seen[$];
    foreach (frames[i]) begin
      int found;
      found = -1;
      foreach (seen[s]) if (seen[s] == rtp_ssrc(frames[i])) found = s;
      if (found < 0) begin
        pmap_frame empty[$];
        seen.push_back(rtp_ssrc(frames[i]));
        flows.push_back(empty);
        found = seen.size() - 1;
      end
      flows[found].push_back(frames[i]);
    end
  endfunction

  // the first packet of a flow that learns (or relearns) a location leaves as an IR there
  function automatic void check_first_ir(ctx_packet packets[$], int expected_id, string what);
    if (packets.size() == 0 || !packets[0].delivered) begin
      fail($sformatf("%s: first packet not delivered", what));
      return;
    end
    check(packets[0].packet_type() == int'(PMAP_PACKET_IR) && packets[0].meta.ctx_valid &&
          (expected_id < 0 || int'(packets[0].meta.ctx_id) == expected_id),
          $sformatf("%s: %s left as type %0d context %0d, expected an IR at context %0d", what,
                    packets[0].name(), packets[0].packet_type(), packets[0].meta.ctx_id,
                    expected_id));
  endfunction

  // A flow learns a location, is deleted, and the location is learned again by the same key
  // with new sequence fields and then by a key of the same way 0 bucket. Each new flow starts
  // with an IR although the state RAM still holds the full state of the flow before it.
  task automatic test_learn_reuse();
    pmap_frame first[$];
    pmap_frame again[$];
    pmap_frame collide[$];
    pmap_frame candidates[$][$];
    ctx_packet first_packets[$];
    ctx_packet again_packets[$];
    ctx_packet collide_packets[$];
    pmap_model_fields_pkg::key_word_t key;
    pmap_model_fields_pkg::key_word_t first_key;
    int location;
    int chosen;
    logic [31:0] learned;

    ctx_start("reuse_first", first);
    load_case("reuse_restart", again);
    load_case("reuse_collide", collide);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 6);

    ctx_queue(first, first_packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(first_packets));
    check_first_ir(first_packets, -1, "flow A");
    location = int'(first_packets[0].meta.ctx_id);
    first_key = reuse_key(first[0], PROFILE_VOICE);
    check(location == int'(pmap_model_fields_pkg::bucket_of(first_key, 0)),
          $sformatf("flow A learned context %0d, its way 0 bucket is %0d", location,
                    pmap_model_fields_pkg::bucket_of(first_key, 0)));

    // delete by the key the readout returns
    context_readout(32'(location), key);
    check((key & pmap_model_fields_pkg::match_mask(first_key)) == first_key && key[31],
          "readout of flow A's context does not hold its key");
    context_command(CTX_OP_DELETE);

    ctx_queue(again, again_packets);
    drain(200000);
    void'(ctx_check_compressed(again_packets));
    check_first_ir(again_packets, location, "flow A restarted after a delete");

    context_readout(32'(location), key);
    context_command(CTX_OP_DELETE);

    // the candidate the model's hash puts in A's way 0 bucket
    split_flows(collide, candidates);
    chosen = -1;
    foreach (candidates[c])
      if (chosen < 0 && pmap_model_fields_pkg::bucket_of(reuse_key(candidates[c][0], PROFILE_VOICE),
                                                         0) == location)
        chosen = c;
    if (chosen < 0) begin
      fail($sformatf("no flow of reuse_collide shares way 0 bucket %0d under the model's hash",
                     location));
      return;
    end
    $display("INFO learn reuse: flow A at context %0d, colliding flow %0d of %0d", location, chosen,
             candidates.size());
    ctx_queue(candidates[chosen], collide_packets);
    drain(200000);
    void'(ctx_check_compressed(collide_packets));
    check_first_ir(collide_packets, location, "a new key in a deleted location");

    read_port_counter(0, CNT_LEARN, learned);
    check(learned == 32'd3, $sformatf("CNT_LEARN %0d after three flows learned, expected 3",
                                      learned));

    // the far end takes every flow under one CID, each new one starting from its IR
    ctx_feed_in_order();
    void'(ctx_check_loopback());
  endtask

  // far-end frame of a compressed packet under another CID; the CID is outside the CRC image
  function automatic ctx_packet send_with_cid(ctx_packet packet, int cid, int port, int gap);
    pmap_frame frame;
    byte unsigned data[];
    data = new[packet.out.size()];
    foreach (packet.out[i]) data[i] = packet.out[i];
    data[0] = {1'b1, 7'(cid >> 8)};
    data[1] = 8'(cid);
    frame = new(port, CARRIER_DECOMPRESS, port[0], gap, data, packet.original.case_name,
                packet.original.case_index);
    packet.peer = ctx_send(frame, packet.original);
    return packet.peer;
  endfunction

  localparam int unsigned REUSE_FOLLOWERS = 4;
  localparam int unsigned REUSE_PERIOD = REFRESH_INTERVAL;

  // Two flows alternate under one CID at the far end. Each round sends one flow's refresh IR
  // and the compressed packets behind it on both ports, so every IR replaces a live context
  // whose static fields differ, and the packets behind it must be rebuilt with the new ones.
  task automatic test_cid_reuse();
    pmap_frame frames[$];
    pmap_frame flows[$][$];
    ctx_packet packets[$];
    ctx_packet by_flow[2][$];
    int cid;
    int rounds;
    int misses;
    int covered[string];

    ctx_start("cid_reuse", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 75 + rng.below(20), 4);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(300000);
    void'(ctx_check_compressed(packets));
    foreach (packets[i]) by_flow[rtp_ssrc(packets[i].original) == rtp_ssrc(packets[0].original) ?
                                 0 : 1].push_back(packets[i]);
    cid = by_flow[0][0].wire_cid();
    check(by_flow[1][0].wire_cid() != cid, "both flows compressed under one CID");

    rounds = 0;
    misses = 0;
    for (int period = 1; (period + 1) * int'(REUSE_PERIOD) <= by_flow[0].size(); period++) begin
      for (int flow = 0; flow < 2; flow++) begin
        ctx_packet ir;
        ctx_packet sent[$];
        int ir_port;
        int j;
        j = period * int'(REUSE_PERIOD);
        ir = by_flow[flow][j];
        if (ir.packet_type() != int'(PMAP_PACKET_IR)) begin
          fail($sformatf("%s is packet %0d of its flow and not a refresh IR", ir.name(), j));
          continue;
        end
        ir_port = (rounds / 2) % 2;
        sent.push_back(send_with_cid(ir, cid, ir_port, 0));
        for (int k = 1; k <= int'(REUSE_FOLLOWERS); k++) begin
          ctx_packet follower;
          int port;
          follower = by_flow[flow][j+k];
          if (follower.packet_type() != int'(PMAP_PACKET_COMPRESSED)) begin
            fail($sformatf("%s follows a refresh IR and is not compressed", follower.name()));
            continue;
          end
          port = k % 2 == 1 ? 1 - ir_port : ir_port;
          // A first follower that completed its window before the IR would meet the other
          // flow's context, where a CRC-3 passes one wrong header in eight. Completing g - 1
          // cycles after the IR's window, it enters S0 about g - 1 cycles behind it.
          sent.push_back(send_with_cid(follower, cid, port,
                                       k == 1 ? 2 + (rounds / 4) % 4 : int'(rng.below(3))));
        end
        drain(100000);

        // every packet admitted behind the IR and ahead of the packets after it in sequence is
        // rebuilt with this flow's static fields; one overtaken twice may fail its CRC
        foreach (sent[i]) begin
          longint behind;
          bit overtaken;
          if (i == 0) continue;
          behind = sent[i].admit_cycle - sent[0].admit_cycle;
          if (behind >= 1 && behind <= 3)
            covered[$sformatf("IR on port %0d, packet %0d cycles behind on port %0d", ir_port,
                              behind, sent[i].frame.port)] = 1;
          overtaken = 1'b0;
          for (int later = i + 1; later < sent.size(); later++)
            if (sent[later].admit_cycle < sent[i].admit_cycle) overtaken = 1'b1;
          if (behind <= 0 || overtaken) continue;
          if (!(sent[i].delivered && sent[i].meta.mode == MODE_DECOMPRESS &&
                sent[i].same_as_original())) begin
            $display("MISS %s: %0d cycles behind the IR of round %0d, rebuilt %0b (%s %s)",
                     sent[i].name(), behind, rounds, sent[i].same_as_original(),
                     sent[i].meta.mode.name(), sent[i].meta.crc_outcome.name());
            misses++;
          end
        end
        check(sent[0].delivered && sent[0].same_as_original(),
              $sformatf("%s: the IR reusing CID %0d was not rebuilt", sent[0].name(), cid));
        rounds++;
      end
    end
    check(misses == 0, $sformatf("%0d packets behind a CID-reusing IR not rebuilt", misses));

    // the IR is followed 1, 2 and 3 cycles later on the other port and 3 cycles later on its own
    for (int ir_port = 0; ir_port < PORTS; ir_port++)
      for (int behind = 1; behind <= 3; behind++)
        for (int port = 0; port < PORTS; port++) begin
          string bin;
          if (port == ir_port && behind < 3) continue;
          bin = $sformatf("IR on port %0d, packet %0d cycles behind on port %0d", ir_port, behind,
                          port);
          check(covered.exists(bin), {"not covered: ", bin});
        end
    $display("INFO cid reuse: %0d rounds under CID %0d, %0d timing cases covered", rounds, cid,
             covered.size());
  endtask
