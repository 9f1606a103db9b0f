  // LSB window widths: formats 2 to 11 carry only sequence number bits, 12 to 15 the timestamp
  // as well, and the profiles of the two carriers differ in loss window and smallest widths
  localparam int unsigned CARRIER_LSB_NARROW = 33;
  localparam int unsigned CARRIER_LSB_WIDE = 34;
  localparam int unsigned PROFILE_LSB_NARROW = 6;
  localparam int unsigned PROFILE_LSB_WIDE = 7;

  function automatic pmap_format_t lsb_format(int unsigned index);
    int unsigned k_sn[16] = '{0, 0, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16, 16, 16, 16, 16};
    int unsigned k_ts[16] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, 8, 16, 32};
    if (index == 0) return pmap_header_format(PMAP_PACKET_IR, PMAP_CRC_8);
    if (index == 1) return pmap_header_format(PMAP_PACKET_IR_DYN, PMAP_CRC_8);
    return pmap_compressed_format(5'(k_sn[index]), 6'(k_ts[index]),
                                  index < 7 ? PMAP_CRC_7 : PMAP_CRC_8, 1'b1, 1'(index >= 12),
                                  1'b0);
  endfunction

  function automatic pmap_profile_t lsb_profile(int unsigned index);
    pmap_profile_t profile;
    profile = context_profile(PROFILE_VOICE);
    profile.ir_format = 4'd0;
    profile.ir_dyn_format = 4'd1;
    if (index == PROFILE_LSB_NARROW) begin
      profile.loss_window = 5'd1;
      profile.min_sn_width = 5'd2;
      profile.min_ts_width = 5'd4;
      profile.format_mask = 16'hFFFC & ~16'(1 << 14);
    end else begin
      profile.loss_window = 5'd3;
      profile.min_sn_width = 5'd3;
      profile.min_ts_width = 5'd8;
      profile.format_mask = 16'hFFFC;
    end
    return profile;
  endfunction

  task automatic program_lsb();
    for (int f = 0; f < FORMATS; f++)
      write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(f * FORMAT_STRIDE), FORMAT_WORDS,
                  256'(pmap_format_word(lsb_format(f))));
    for (int p = PROFILE_LSB_NARROW; p <= PROFILE_LSB_WIDE; p++)
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(p * PROFILE_STRIDE), PROFILE_WORDS,
                  256'(pmap_profile_word(lsb_profile(p))));
    write_carrier(CARRIER_LSB_NARROW, carrier_word(1'b1, MODE_COMPRESS, PROFILE_LSB_NARROW,
                                                   PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_LSB_WIDE, carrier_word(1'b1, MODE_COMPRESS, PROFILE_LSB_WIDE,
                                                 PARSE_START_STRICT, COMPRESS_GROWTH));
    // the carriers' own profiles apply with no catch-all entry
    write_class_entry(CLASS_CATCH_ALL, '0, '0, 1'b0, MODE_COMPRESS, 7);
    commit_tables();
  endtask

  task automatic test_lsb_widths();
    pmap_frame frames[$];
    ctx_packet packets[$];
    string kinds[$];
    int formats[$];
    int descriptor;
    string line;
    int used[int];
    ctx_start("ctx_lsb_widths", frames);
    program_lsb();

    descriptor = $fopen({case_folder, "/ctx_lsb_widths_expect.txt"}, "r");
    if (descriptor == 0) begin
      fail("cannot read ctx_lsb_widths_expect.txt");
      return;
    end
    while ($fgets(line, descriptor) != 0) begin
      int index;
      int format;
      string kind;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s %d", index, kind, format) != 3 || index != kinds.size()) begin
        fail($sformatf("bad line in ctx_lsb_widths_expect.txt: %s", line));
        break;
      end
      kinds.push_back(kind);
      formats.push_back(format);
    end
    $fclose(descriptor);
    check(kinds.size() == frames.size(),
          $sformatf("%0d expectations for %0d frames", kinds.size(), frames.size()));

    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 65 + rng.below(30), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());

    foreach (packets[i]) begin
      ctx_packet packet;
      int type_expected;
      packet = packets[i];
      if (i >= kinds.size() || !packet.delivered) continue;
      type_expected = kinds[i] == "ir" ? int'(PMAP_PACKET_IR) :
          kinds[i] == "ir_dyn" ? int'(PMAP_PACKET_IR_DYN) : int'(PMAP_PACKET_COMPRESSED);
      check(packet.packet_type() == type_expected &&
            (type_expected != int'(PMAP_PACKET_COMPRESSED) || int'(packet.meta.format) == formats[i]),
            $sformatf("%s sent type %0d format %0d, the width rule gives %s format %0d",
                      packet.name(), packet.packet_type(), packet.meta.format, kinds[i],
                      formats[i]));
      if (packet.packet_type() == int'(PMAP_PACKET_COMPRESSED)) begin
        int key;
        key = 100 * int'(packet.frame.carrier) + int'(packet.meta.format);
        used[key] = used.exists(key) ? used[key] + 1 : 1;
      end
    end

    // every width a profile allows, and none below its smallest
    for (int p = PROFILE_LSB_NARROW; p <= PROFILE_LSB_WIDE; p++) begin
      pmap_profile_t profile;
      int carrier;
      string text;
      profile = lsb_profile(p);
      carrier = p == PROFILE_LSB_NARROW ? CARRIER_LSB_NARROW : CARRIER_LSB_WIDE;
      text = "";
      for (int f = 2; f < FORMATS; f++) begin
        pmap_format_t format;
        bit allowed;
        int key;
        format = lsb_format(f);
        key = 100 * carrier + f;
        allowed = profile.format_mask[f] && format.k_sn >= profile.min_sn_width &&
            (format.k_ts == 0 || format.k_ts == 32 || format.k_ts >= 6'(profile.min_ts_width));
        if (used.exists(key)) text = {text, $sformatf(" %0d/%0d:%0d", format.k_sn, format.k_ts, used[key])};
        check(allowed == used.exists(key),
              $sformatf("carrier %0d (L %0d) %s format %0d (k_sn %0d, k_ts %0d)", carrier,
                        profile.loss_window, allowed ? "never used" : "used", f, format.k_sn,
                        format.k_ts));
      end
      $display("INFO lsb widths: L %0d, k_sn/k_ts:packets%s", profile.loss_window, text);
    end
  endtask

  // lengths across the three-beat window and up to 1,518 bytes, with ingress gaps
  task automatic test_length_formats();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int sizes[int];
    int inferred;
    int carried_long;
    int carried_padded;
    ctx_start("ctx_length_formats", frames);
    program_kinds();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 30, 6, 70 + rng.below(25), 6);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());

    // only frames that end inside the window may leave the length to the far end
    inferred = 0;
    carried_long = 0;
    carried_padded = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      pmap_format_t format;
      int size;
      int length;
      packet = packets[i];
      size = packet.original.data.size();
      if (packet.peer != null && packet.peer.delivered && packet.peer.same_as_original())
        sizes[size] = 1;
      if (!packet.delivered || packet.packet_type() != int'(PMAP_PACKET_COMPRESSED)) continue;
      format = kinds_format(int'(packet.meta.format));
      length = frame_ipv6(packet.original) ? 40 + int'(frame_word(packet.original, 4)) :
          int'(frame_word(packet.original, 2));
      if (!format.length) begin
        inferred++;
        check(size <= int'(WINDOW_BYTES) && length == size,
              $sformatf("%s of %0d bytes (IP packet %0d) left in format %0d without a length",
                        packet.name(), size, length, packet.meta.format));
      end else if (size > int'(WINDOW_BYTES)) begin
        carried_long++;
      end else if (length < size) begin
        carried_padded++;
      end
    end
    $display("INFO lengths: %0d sizes rebuilt, %0d compressed without a length, %0d long and %0d padded with one",
             sizes.size(), inferred, carried_long, carried_padded);
    check(inferred > 0 && carried_long > 0 && carried_padded > 0,
          "the formats with and without a length were not both exercised");
    for (int size = 150; size <= 260; size++)
      check(sizes.exists(size), $sformatf("no frame of %0d bytes was rebuilt", size));
    check(sizes.exists(1518), "no frame of 1518 bytes was rebuilt");
  endtask

  // A silence of more than 2**16 strides moves TS_scaled further than its low 16 bits show, and
  // every packet must still be rebuilt, because no field may leave its interpretation interval.
  task automatic test_ts_wide_jump();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_start("ctx_ts_wide_jump", frames);
    program_lsb();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 80, 4);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));
    foreach (packets[i])
      if (packets[i].delivered && packets[i].packet_type() == int'(PMAP_PACKET_COMPRESSED) &&
          lsb_format(int'(packets[i].meta.format)).k_ts != 0)
        $display("INFO wide jump: %s sent in format %0d (k_ts %0d)", packets[i].name(),
                 packets[i].meta.format, lsb_format(int'(packets[i].meta.format)).k_ts);
    void'(ctx_check_loopback());
  endtask
