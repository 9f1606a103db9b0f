  // the longest ingress frame, and the compressed format of the far end's long flow: 8 bits of
  // SN, 16 of TS_scaled, CRC-8, the length and the UDP checksum make 11 bytes
  localparam int unsigned LONG_FRAME_LAST = 16383;
  localparam int unsigned LONG_IR_PREFIX = 16;
  localparam int unsigned LONG_FORMAT = 15;
  localparam int unsigned LONG_DECOMPRESS_GROWTH = 29;

  function automatic int ip_packet_bytes(pmap_frame frame);
    if (frame.data[0][7:4] == 4'd6) return 40 + int'(frame_word(frame, 4));
    return int'(frame_word(frame, 2));
  endfunction

  function automatic bit long_length_agrees(pmap_frame frame);
    return frame.data.size() == ip_packet_bytes(frame);
  endfunction

  // the kinds programme with no packet length limit, and the long flow's format alone on
  // UDP-RTP/IPv4
  task automatic program_long_frames();
    pmap_profile_t profile;
    program_kinds();
    write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(LONG_FORMAT * FORMAT_STRIDE), FORMAT_WORDS,
                256'(pmap_format_word(pmap_compressed_format(8, 16, PMAP_CRC_8, 1'b1, 1'b0, 1'b1))));
    foreach (KINDS_PROFILES[i]) begin
      profile = kinds_profile(KINDS_PROFILES[i]);
      profile.max_packet = '1;
      if (KINDS_PROFILES[i] == PROFILE_RTP_IPV4) profile.format_mask = format_mask('{LONG_FORMAT});
      write_profile(KINDS_PROFILES[i], profile);
    end
    profile = context_profile(PROFILE_VOICE);
    profile.max_packet = '1;
    write_profile(PROFILE_VOICE, profile);
    commit_tables();
  endtask

  // Port 0 frames go as they are. Port 1 frames are compressed by the far end's model first, and
  // must arrive in the format of the long flow, no longer than the longest ingress frame.
  task automatic long_send(pmap_frame frames[$], bit agree, pmap_context_model far,
                           ref ctx_packet packets[$]);
    foreach (frames[i]) begin
      pmap_frame frame;
      ctx_packet packet;
      frame = frames[i];
      if (long_length_agrees(frame) != agree) continue;
      if (frame.port == 0) begin
        packet = ctx_send(frame, frame);
      end else begin
        pmap_expect far_end;
        pmap_frame compressed;
        far_end = far.predict(frame, far.bank_active);
        if (far_end.drop || far_end.meta.mode != MODE_COMPRESS ||
            far_end.meta.reason != REASON_NONE) begin
          fail($sformatf("the far-end model did not compress %s: %s", frame.name(),
                         far_end.describe()));
          return;
        end
        compressed = new(1, CARRIER_DECOMPRESS, 1'b1, 0, far_end.data, frame.case_name,
                         frame.case_index);
        check(compressed.data.size() <= int'(LONG_FRAME_LAST),
              $sformatf("%s compressed to %0d bytes", frame.name(), compressed.data.size()));
        if (frame.data.size() >= int'(LONG_FRAME_LAST))
          check(far_end.data.size() > 2 && far_end.data[2][7:6] == PMAP_PACKET_COMPRESSED &&
                int'(far_end.meta.format) == int'(LONG_FORMAT) &&
                frame.data.size() - compressed.data.size() == int'(LONG_DECOMPRESS_GROWTH),
                $sformatf("%s compressed to %0d bytes in format %0d, expected %0d in format %0d",
                          frame.name(), compressed.data.size(), far_end.meta.format,
                          frame.data.size() - int'(LONG_DECOMPRESS_GROWTH), LONG_FORMAT));
        packet = ctx_send(compressed, frame);
      end
      packet.index = i;
      packets.push_back(packet);
    end
  endtask

  // Egress frame and flag of each packet from the frame's own IP header, then the counter and
  // interrupt. flagged counts the packets the header rule flags on each port.
  task automatic long_check(ctx_packet packets[$], string phase, ref int flagged[PORTS]);
    logic [31:0] value;
    logic [31:0] counted[PORTS];
    int longest[PORTS];
    for (int p = 0; p < PORTS; p++) longest[p] = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      pmap_frame original;
      bit mismatch;
      int port;
      packet = packets[i];
      original = packet.original;
      port = int'(packet.frame.port);
      mismatch = !long_length_agrees(original);
      if (!packet.delivered) begin
        fail($sformatf("%s: %s not delivered (dropped %0b)", phase, packet.name(), packet.dropped));
        continue;
      end
      if (port == 0)
        check(packet.meta.mode == MODE_COMPRESS && packet.packet_type() == int'(PMAP_PACKET_IR) &&
              packet.out.size() == original.data.size() + int'(LONG_IR_PREFIX),
              $sformatf("%s: %s left %0d bytes, mode %s, type %0d, expected an IR of %0d bytes",
                        phase, packet.name(), packet.out.size(), packet.meta.mode.name(),
                        packet.packet_type(), original.data.size() + int'(LONG_IR_PREFIX)));
      else
        check(packet.meta.mode == MODE_DECOMPRESS && packet.same_as_original(),
              $sformatf("%s: %s left %0d bytes, mode %s, reason %s, expected the original of %0d",
                        phase, packet.name(), packet.out.size(), packet.meta.mode.name(),
                        packet.meta.reason.name(), original.data.size()));
      check(packet.meta.length_mismatch == mismatch,
            $sformatf("%s: %s of %0d bytes in, %0d out, IP packet %0d: length_mismatch %0b, expected %0b",
                      phase, packet.name(), packet.frame.data.size(), packet.out.size(),
                      ip_packet_bytes(original), packet.meta.length_mismatch, mismatch));
      if (mismatch) flagged[port]++;
      if (packet.out.size() > longest[port]) longest[port] = packet.out.size();
    end

    // the counter and interrupt as the flags above
    for (int p = 0; p < PORTS; p++) begin
      read_port_counter(p, CNT_LENGTH_MISMATCH, counted[p]);
      check(counted[p] == 32'(flagged[p]),
            $sformatf("%s: port %0d CNT_LENGTH_MISMATCH %0d, expected %0d", phase, p, counted[p],
                      flagged[p]));
    end
    axil_read(REG_IRQ_STATUS, value);
    check(value[IRQ_LENGTH_MISMATCH_BIT] == (flagged[0] + flagged[1] != 0),
          $sformatf("%s: IRQ_STATUS %08h, expected IRQ_LENGTH_MISMATCH %0b", phase, value,
                    flagged[0] + flagged[1] != 0));
    $display("INFO long frames %s: %0d packets, longest egress %0d and %0d bytes, CNT_LENGTH_MISMATCH %0d and %0d (expected %0d and %0d)",
             phase, packets.size(), longest[0], longest[1], counted[0], counted[1], flagged[0],
             flagged[1]);
  endtask

  // IRs and rebuilt frames past 16,383 bytes whose lengths agree leave unflagged, then frames
  // whose lengths contradict their IP header are flagged, counted and raise the interrupt
  task automatic test_long_frames();
    pmap_frame frames[$];
    ctx_packet agreeing[$];
    ctx_packet contradicting[$];
    pmap_context_model far;
    int flagged[PORTS];
    int past[PORTS];
    ctx_start("long_frames", frames);
    program_long_frames();
    far = new();
    far.tables = model.tables;
    far.bank_active = model.bank_active;
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 70, 8);

    long_send(frames, 1'b1, far, agreeing);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
    flagged = '{0, 0};
    long_check(agreeing, "lengths agree", flagged);

    // the case must reach past the longest ingress frame on both sides
    past = '{0, 0};
    foreach (agreeing[i])
      if (agreeing[i].out.size() > int'(LONG_FRAME_LAST)) past[agreeing[i].frame.port]++;
    check(past[0] != 0 && past[1] != 0,
          $sformatf("%0d compressed and %0d decompressed frames past %0d bytes", past[0], past[1],
                    LONG_FRAME_LAST));

    long_send(frames, 1'b0, far, contradicting);
    drain(400000);
    long_check(contradicting, "lengths contradict", flagged);
    check(contradicting.size() != 0 && flagged[0] != 0 && flagged[1] != 0,
          "no frame of either side contradicted its IP header");
  endtask
