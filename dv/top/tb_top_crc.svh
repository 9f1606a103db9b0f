  // CRC registers as polynomial, initial value, final XOR and reflections; none of the 3, 7 and 8
  // bit settings is the example one
  typedef struct {
    logic [31:0] polynomial;
    logic [31:0] initial_value;
    logic [31:0] final_xor;
    logic [1:0]  reflect;
  } crc_setting_t;

  function automatic crc_setting_t crc_example_setting(int width);
    crc_reg_raw_t raw;
    crc_setting_t setting;
    raw = pmap_crc_example(2'(width));
    setting.polynomial = raw[31:0];
    setting.initial_value = raw[63:32];
    setting.final_xor = raw[95:64];
    setting.reflect = raw[97:96];
    return setting;
  endfunction

  function automatic crc_setting_t crc_other_setting(int width);
    crc_setting_t setting;
    case (2'(width))
      PMAP_CRC_3: setting = '{32'h5, 32'h2, 32'h0, 2'b00};
      PMAP_CRC_7: setting = '{32'h09, 32'h35, 32'h11, 2'b01};
      PMAP_CRC_8: setting = '{32'h9B, 32'h5A, 32'h00, 2'b10};
      default: setting = '{32'h1EDC_6F41, 32'h1234_5678, 32'h0, 2'b11};
    endcase
    return setting;
  endfunction

  task automatic write_crc_setting(int width, crc_setting_t setting);
    logic [255:0] raw;
    raw = '0;
    raw[31:0] = setting.polynomial;
    raw[63:32] = setting.initial_value;
    raw[95:64] = setting.final_xor;
    raw[97:96] = setting.reflect;
    write_words(REG_CRC_BASE + AXIL_ADDR_W'(width * CRC_STRIDE), CRC_REG_WORDS, raw);
  endtask

  // the header check learns the registers of a bank and the format table from the egress file
  function automatic void egress_crc_setting(int bank, int width, crc_setting_t setting);
    if (egress_file == 0) return;
    $fwrite(egress_file, "# crc %0d %0d %08h %08h %08h %0h\n", bank, crc_bits_of(2'(width)),
            setting.polynomial, setting.initial_value, setting.final_xor, setting.reflect);
  endfunction

  function automatic void egress_format(int index, pmap_format_t format);
    if (egress_file == 0) return;
    $fwrite(egress_file, "# format %0d %0d %0d %0d %0d %0d %0d %0d\n", index, format.packet_type,
            crc_bits_of(format.crc), format.length, format.marker, format.ip_id, format.k_sn,
            format.k_ts);
  endfunction

  // every kind over both versions, each profile with compressed formats of one CRC width
  function automatic pmap_format_t crc_width_format(int unsigned index);
    logic [1:0] widths[4] = '{PMAP_CRC_3, PMAP_CRC_7, PMAP_CRC_8, PMAP_CRC_32};
    int unsigned k_sn[4] = '{4, 6, 8, 8};
    if (index < FORMAT_IR_DYN_WIDE + 1 || index > 11) return kinds_format(index);
    return pmap_compressed_format(5'(k_sn[(index - 4) / 2]), 0, widths[(index - 4) / 2], 1'b0,
                                  1'b0, 1'(index % 2));
  endfunction

  function automatic logic [15:0] crc_width_mask(int unsigned profile);
    case (profile)
      PROFILE_IP_ONLY_IPV4: return format_mask('{4, 5});
      PROFILE_UDP_IPV4, PROFILE_RTP_IPV6: return format_mask('{6, 7});
      PROFILE_UDP_IPV6: return format_mask('{8, 9});
      default: return format_mask('{10, 11});
    endcase
  endfunction

  task automatic test_crc_widths();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int widths[int];
    ctx_start("ctx_crc_widths", frames);
    program_kinds();
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      crc_setting_t setting;
      setting = width == int'(PMAP_CRC_32) ? crc_example_setting(width) : crc_other_setting(width);
      write_crc_setting(width, setting);
      for (int bank = 0; bank < 2; bank++) egress_crc_setting(bank, width, setting);
    end
    for (int f = 0; f < FORMATS; f++) begin
      write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(f * FORMAT_STRIDE), FORMAT_WORDS,
                  256'(pmap_format_word(crc_width_format(f))));
      egress_format(f, crc_width_format(f));
    end
    foreach (KINDS_PROFILES[i]) begin
      pmap_profile_t profile;
      profile = kinds_profile(KINDS_PROFILES[i]);
      profile.format_mask = crc_width_mask(KINDS_PROFILES[i]);
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(KINDS_PROFILES[i] * PROFILE_STRIDE),
                  PROFILE_WORDS, 256'(pmap_profile_word(profile)));
    end
    commit_tables();
    if (egress_file != 0) $fwrite(egress_file, "# require crc 3 7 8 32\n");

    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60 + rng.below(30), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());

    // every width in a compressed format, and CRC-8 and CRC-32 in IR and IR-DYN
    foreach (packets[i]) begin
      ctx_packet packet;
      pmap_format_t format;
      int key;
      packet = packets[i];
      if (!packet.delivered || packet.packet_type() < 0) continue;
      format = crc_width_format(int'(packet.meta.format));
      key = 100 * packet.packet_type() + crc_bits_of(format.crc);
      widths[key] = widths.exists(key) ? widths[key] + 1 : 1;
    end
    foreach (widths[key])
      $display("INFO crc widths: packet type %0d CRC-%0d %0d packets", key / 100, key % 100,
               widths[key]);
    for (int width = 0; width < CRC_WIDTHS; width++)
      check(widths.exists(crc_bits_of(2'(width))),
            $sformatf("no compressed packet with CRC-%0d", crc_bits_of(2'(width))));
    check(widths.exists(208) && widths.exists(232) && widths.exists(108) && widths.exists(132),
          "IR and IR-DYN did not both use CRC-8 and CRC-32");
  endtask

  // commit of CRC registers under compressed traffic; the far end switches at the packet the
  // compressor switched at

  localparam int unsigned COMMIT_AFTER_FRAMES = 110;

  task automatic write_crc_bank(bit other);
    for (int width = 0; width < CRC_WIDTHS; width++)
      write_crc_setting(width, other ? crc_other_setting(width) : crc_example_setting(width));
  endtask

  task automatic test_crc_commit();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int old_bank;
    int bank_of[int];
    int on_old;
    int on_new;
    longint write_cycle;
    logic [31:0] value;
    ctx_start("ctx_crc_commit", frames);
    old_bank = model.bank_active;
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      egress_crc_setting(old_bank, width, crc_example_setting(width));
      egress_crc_setting(1 - old_bank, width, crc_other_setting(width));
    end
    for (int f = 0; f < FORMATS; f++) egress_format(f, context_format(f));
    egress_bank_written = '{99, 99};
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 6);

    // the compressor switches under traffic
    write_crc_bank(1'b1);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    while (frames_admitted[0] < int'(COMMIT_AFTER_FRAMES) && !finished) @(posedge clk);
    commit_crc_only = 1'b1;
    write_cycle = enabled_cycle;
    commit_tables();
    drain(400000);
    commit_crc_only = 1'b0;
    void'(ctx_check_compressed(packets));

    // the bank each packet used, settled by its bytes where the commit made it ambiguous
    on_old = 0;
    on_new = 0;
    foreach (packets[i])
      bank_of[packets[i].index] = settled_bank.exists(packets[i].frame.serial) ?
          settled_bank[packets[i].frame.serial] : old_bank;
    foreach (packets[i]) begin
      if (packets[i].admit_cycle < write_cycle)
        check(bank_of[packets[i].index] == old_bank,
              $sformatf("%s admitted before the commit used the new bank", packets[i].name()));
      if (bank_of[packets[i].index] == old_bank) on_old++;
      else on_new++;
    end
    $display("INFO crc commit: %0d packets compressed under the old registers, %0d under the new, %0d settled by their bytes",
             on_old, on_new, ambiguous_log.size());
    check(on_old > 0 && on_new > 0, "the commit did not fall inside the compressed traffic");

    // the far end starts from the old registers again
    write_crc_bank(1'b0);
    commit_tables();
    write_crc_bank(1'b1);
    foreach (ctx_order[i]) begin
      ctx_packet packet;
      packet = ctx_order[i];
      if (!ctx_feeds(packet) || !packet.delivered || bank_of[packet.index] != old_bank) continue;
      ctx_feed(packet);
    end
    tx_enable = '{1'b1, 1'b1};
    while ((tx_queue[1].size() != 0 || tx_frame[1] != null || admit_pending[1].size() != 0) &&
           !finished)
      @(posedge clk);
    commit_crc_only = 1'b1;
    commit_tables();
    commit_crc_only = 1'b0;
    foreach (ctx_order[i]) begin
      ctx_packet packet;
      packet = ctx_order[i];
      if (!ctx_feeds(packet) || !packet.delivered || bank_of[packet.index] == old_bank) continue;
      ctx_feed(packet);
    end
    drain(400000);

    void'(ctx_check_loopback());
    foreach (ctx_fed[i]) begin
      ctx_packet peer;
      peer = ctx_fed[i].peer;
      if (peer != null && peer.delivered)
        check(peer.meta.crc_outcome == CRC_PASS,
              $sformatf("%s decompressed with %s, expected the primary decode", peer.name(),
                        peer.meta.crc_outcome.name()));
    end
    check(frames_dropped[1] == 0, $sformatf("%0d frames dropped on the far end", frames_dropped[1]));
    read_port_counter(1, CNT_DROP_CRC, value);
    check(value == 0, $sformatf("CNT_DROP_CRC of the far end %0d", value));
  endtask

  // a moved offset whose carrying packets are lost: the decompressor fails the CRC, falls back
  // after F failures and recovers at the next refresh IR

  localparam int unsigned OFFSET_FAILURE_LIMIT = 2;
  localparam int unsigned OFFSET_REFRESH = 24;

  function automatic logic [15:0] timestamp_offset(pmap_frame frame);
    logic [31:0] timestamp;
    int at;
    at = ip_header_bytes(frame) + 8;
    timestamp = {frame_word(frame, at + 4), frame_word(frame, at + 6)};
    return 16'(timestamp / VOICE_STRIDE) - rtp_sequence(frame);
  endfunction

  task automatic test_offset_change();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_profile_t profile;
    logic [31:0] offsets[logic [31:0]];
    int position[logic [31:0]];
    int changed[logic [31:0]];
    int moved;
    logic [31:0] value;
    ctx_start("ctx_offset_change", frames);
    profile = context_profile(PROFILE_REPAIR);
    profile.failure_limit = 4'(OFFSET_FAILURE_LIMIT);
    profile.refresh_packets = 16'(OFFSET_REFRESH);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_REPAIR * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(profile)));

    // the far end's contexts take the profile of the decompressing classifier entry
    profile = context_profile(PROFILE_VOICE);
    profile.failure_limit = 4'(OFFSET_FAILURE_LIMIT);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_VOICE * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_word(profile)));
    commit_tables();

    // the packet that moves an offset and the L - 1 behind it are lost
    foreach (frames[i]) begin
      logic [31:0] flow;
      logic [31:0] now;
      flow = rtp_ssrc(frames[i]);
      now = {timestamp_offset(frames[i]), ip_id_offset(frames[i])};
      if (!position.exists(flow)) position[flow] = 0;
      if (offsets.exists(flow) && now != offsets[flow]) changed[flow] = position[flow];
      if (changed.exists(flow) && position[flow] - changed[flow] < int'(REPAIR_WINDOW))
        ctx_withhold[i] = 1'b1;
      offsets[flow] = now;
      position[flow]++;
    end
    check(changed.size() == 2, $sformatf("%0d flows move an offset, the case holds two",
                                         changed.size()));

    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));
    ctx_feed_in_order();

    // by position after the change: lost, failed CRC, context state, then rebuilt from the IR
    foreach (position[flow]) position[flow] = 0;
    moved = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      ctx_packet peer;
      logic [31:0] flow;
      int after;
      string expected;
      packet = packets[i];
      flow = rtp_ssrc(packet.original);
      after = changed.exists(flow) ? position[flow] - changed[flow] : -1000;
      position[flow]++;
      peer = packet.peer;
      if (after >= 0 && after < int'(REPAIR_WINDOW)) continue;
      if (after >= int'(REPAIR_WINDOW) && position[flow] - 1 < int'(OFFSET_REFRESH))
        expected = "dropped";
      else
        expected = "rebuilt";
      if (peer != null && peer.delivered)
        check(peer.meta.mode == MODE_DECOMPRESS && peer.same_as_original(),
              $sformatf("%s left port 1 with mode %s and %0d bytes, first difference at %0d",
                        packet.name(), peer.meta.mode.name(), peer.out.size(),
                        peer.first_difference()));
      if (expected == "dropped") begin
        moved++;
        check(peer != null && peer.released && peer.dropped,
              $sformatf("%s is packet %0d after its flow's offset moved unseen and was not dropped",
                        packet.name(), after));
      end else begin
        check(ctx_reconstructed(packet), $sformatf("%s was not rebuilt", packet.name()));
      end
    end
    $display("INFO offset change: %0d packets dropped after an unseen offset change", moved);
    read_port_counter(1, CNT_DROP_CRC, value);
    check(value == 32'(2 * OFFSET_FAILURE_LIMIT),
          $sformatf("CNT_DROP_CRC %0d, expected %0d failures in each of two flows", value,
                    OFFSET_FAILURE_LIMIT));
    read_port_counter(1, CNT_DROP_CTX_STATE, value);
    check(value == 32'(moved) - 32'(2 * OFFSET_FAILURE_LIMIT),
          $sformatf("CNT_DROP_CTX_STATE %0d, expected %0d", value, moved - 2 * OFFSET_FAILURE_LIMIT));
  endtask
