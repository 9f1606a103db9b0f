  // one profile for each kind over each IP version
  localparam int unsigned PROFILE_IP_ONLY_IPV4 = 0;
  localparam int unsigned PROFILE_IP_ONLY_IPV6 = 2;
  localparam int unsigned PROFILE_UDP_IPV4 = 3;
  localparam int unsigned PROFILE_UDP_IPV6 = 4;
  localparam int unsigned PROFILE_RTP_IPV4 = 5;
  localparam int unsigned PROFILE_RTP_IPV6 = 6;
  localparam int unsigned KINDS_PROFILES[6] = '{
      PROFILE_IP_ONLY_IPV4, PROFILE_IP_ONLY_IPV6, PROFILE_UDP_IPV4, PROFILE_UDP_IPV6,
      PROFILE_RTP_IPV4, PROFILE_RTP_IPV6};

  // UDP to these destination ports takes a UDP profile and other UDP an RTP profile
  localparam logic [15:0] UDP_PORT_BASE = 16'h9000;
  localparam logic [15:0] UDP_PORT_MASK = 16'hF000;

  // every frame on this carrier takes an IP-only profile, UDP included
  localparam int unsigned CARRIER_IP_ONLY_ALL = CARRIER_EDGE;

  // the decompressing entry 8 stays in place between them
  localparam int unsigned CLASS_UDP_IPV4 = 6;
  localparam int unsigned CLASS_UDP_IPV6 = 7;
  localparam int unsigned CLASS_RTP_IPV4 = 9;
  localparam int unsigned CLASS_RTP_IPV6 = 10;
  localparam int unsigned CLASS_IP_ONLY_IPV4 = 11;
  localparam int unsigned CLASS_IP_ONLY_IPV6 = 12;

  // takes the place of the invalid entry of the default programme
  localparam int unsigned PARSER_ENTRY_IP_END = 12;

  // compressed formats behind the IR and IR-DYN entries 0 to 3
  function automatic pmap_format_t kinds_format(int unsigned index);
    case (index)
      4: return pmap_compressed_format(4, 0, PMAP_CRC_3, 1'b0, 1'b0, 1'b0);
      5: return pmap_compressed_format(4, 0, PMAP_CRC_7, 1'b0, 1'b0, 1'b1);
      6: return pmap_compressed_format(8, 0, PMAP_CRC_8, 1'b0, 1'b0, 1'b1);
      7: return pmap_compressed_format(4, 0, PMAP_CRC_3, 1'b0, 1'b1, 1'b0);
      8: return pmap_compressed_format(6, 0, PMAP_CRC_7, 1'b0, 1'b1, 1'b1);
      9: return pmap_compressed_format(8, 0, PMAP_CRC_8, 1'b0, 1'b1, 1'b1);
      10: return pmap_compressed_format(4, 0, PMAP_CRC_3, 1'b1, 1'b0, 1'b0);
      11: return pmap_compressed_format(6, 6, PMAP_CRC_7, 1'b1, 1'b0, 1'b1);
      12: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b0, 1'b1);
      13: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b1, 1'b1);
      14: return pmap_compressed_format(16, 32, PMAP_CRC_8, 1'b1, 1'b1, 1'b1);
      15: return pmap_compressed_format(16, 32, PMAP_CRC_7, 1'b1, 1'b0, 1'b1);
      default: return context_format(index);
    endcase
  endfunction

  function automatic pmap_profile_t kinds_profile(int unsigned index);
    pmap_profile_t profile;
    profile = context_profile(PROFILE_VOICE);
    case (index)
      PROFILE_IP_ONLY_IPV4: begin
        profile.kind = PMAP_KIND_IP_ONLY;
        profile.loss_window = 5'd4;
        profile.ir_format = 4'(FORMAT_IR);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN_WIDE);
        profile.format_mask = format_mask('{4, 5, 7, 8});
      end
      PROFILE_IP_ONLY_IPV6: begin
        profile.kind = PMAP_KIND_IP_ONLY;
        profile.ipv6 = 1'b1;
        profile.loss_window = 5'd10;
        profile.ir_format = 4'(FORMAT_IR_WIDE);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN);
        profile.format_mask = format_mask('{4, 6});
      end
      PROFILE_UDP_IPV4: begin
        profile.kind = PMAP_KIND_UDP;
        profile.loss_window = 5'd10;
        profile.ir_format = 4'(FORMAT_IR_WIDE);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN);
        profile.format_mask = format_mask('{5, 6, 9});
      end
      PROFILE_UDP_IPV6: begin
        profile.kind = PMAP_KIND_UDP;
        profile.ipv6 = 1'b1;
        profile.loss_window = 5'd4;
        profile.ir_format = 4'(FORMAT_IR);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN_WIDE);
        profile.format_mask = format_mask('{4, 5});
      end
      PROFILE_RTP_IPV4: begin
        profile.loss_window = 5'd6;
        profile.format_mask = format_mask('{4, 10, 11, 13, 14});
      end
      default: begin
        profile.ipv6 = 1'b1;
        profile.loss_window = 5'd8;
        profile.ir_format = 4'(FORMAT_IR_WIDE);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN_WIDE);
        profile.format_mask = format_mask('{4, 5, 12, 15});
      end
    endcase
    return profile;
  endfunction

  // on top of the context programme, then a second commit
  task automatic program_kinds();
    parser_entry_t rule;
    class_key_t key;
    class_key_t mask;

    // IP without UDP ends after its IP layer. The state mask also takes in states 0 and 3,
    // whose earlier entries match first.
    rule = parser_rule(1'b1, PARSE_START_STRICT, 16'h0000, 16'h0000, LAYER_NONE, LEN_FIXED, 0,
                       PARSE_END, 0);
    rule.mask.state = PARSER_STATE_W'(4'b1100);
    write_parser_entry(PARSER_ENTRY_IP_END, rule);

    for (int f = FORMAT_IR_DYN_WIDE + 1; f < FORMATS; f++)
      write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(f * FORMAT_STRIDE), FORMAT_WORDS,
                  256'(pmap_format_word(kinds_format(f))));
    foreach (KINDS_PROFILES[i])
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(KINDS_PROFILES[i] * PROFILE_STRIDE),
                  PROFILE_WORDS, 256'(pmap_profile_word(kinds_profile(KINDS_PROFILES[i]))));

    // UDP kinds on the compressing carrier
    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_COMPRESS);
    mask.carrier = '1;
    key.protocol = 8'd17;
    mask.protocol = '1;
    mask.ip_version6 = 1'b1;
    key.dst_port = UDP_PORT_BASE;
    mask.dst_port = UDP_PORT_MASK;
    write_class_entry(CLASS_UDP_IPV4, key, mask, 1'b1, MODE_COMPRESS, PROFILE_UDP_IPV4);
    key.ip_version6 = 1'b1;
    write_class_entry(CLASS_UDP_IPV6, key, mask, 1'b1, MODE_COMPRESS, PROFILE_UDP_IPV6);
    key.dst_port = '0;
    mask.dst_port = '0;
    key.ip_version6 = 1'b0;
    write_class_entry(CLASS_RTP_IPV4, key, mask, 1'b1, MODE_COMPRESS, PROFILE_RTP_IPV4);
    key.ip_version6 = 1'b1;
    write_class_entry(CLASS_RTP_IPV6, key, mask, 1'b1, MODE_COMPRESS, PROFILE_RTP_IPV6);

    // everything else, and every frame of the IP-only carrier
    key.protocol = '0;
    mask.protocol = '0;
    mask.carrier = ~CARRIER_W'(CARRIER_COMPRESS ^ CARRIER_IP_ONLY_ALL);
    key.ip_version6 = 1'b0;
    write_class_entry(CLASS_IP_ONLY_IPV4, key, mask, 1'b1, MODE_COMPRESS, PROFILE_IP_ONLY_IPV4);
    key.ip_version6 = 1'b1;
    write_class_entry(CLASS_IP_ONLY_IPV6, key, mask, 1'b1, MODE_COMPRESS, PROFILE_IP_ONLY_IPV6);

    commit_tables();
  endtask

  // the profile a frame of the kinds case is built for
  function automatic int unsigned kinds_frame_profile(pmap_frame frame);
    bit ipv6;
    logic [7:0] protocol;
    int ip_bytes;
    logic [15:0] destination;
    ipv6 = frame.data[0][7:4] == 4'd6;
    protocol = ipv6 ? frame.data[6] : frame.data[9];
    ip_bytes = ipv6 ? 40 : ip_header_bytes(frame);
    destination = frame_word(frame, ip_bytes + 2);
    if (frame.carrier == CARRIER_IP_ONLY_ALL || protocol != 8'd17)
      return ipv6 ? PROFILE_IP_ONLY_IPV6 : PROFILE_IP_ONLY_IPV4;
    if ((destination & UDP_PORT_MASK) == UDP_PORT_BASE)
      return ipv6 ? PROFILE_UDP_IPV6 : PROFILE_UDP_IPV4;
    return ipv6 ? PROFILE_RTP_IPV6 : PROFILE_RTP_IPV4;
  endfunction

  function automatic string kinds_profile_name(int unsigned index);
    case (index)
      PROFILE_IP_ONLY_IPV4: return "IP-only/IPv4";
      PROFILE_IP_ONLY_IPV6: return "IP-only/IPv6";
      PROFILE_UDP_IPV4: return "UDP/IPv4";
      PROFILE_UDP_IPV6: return "UDP/IPv6";
      PROFILE_RTP_IPV4: return "UDP-RTP/IPv4";
      default: return "UDP-RTP/IPv6";
    endcase
  endfunction

  function automatic int crc_bits_of(logic [1:0] crc);
    case (crc)
      PMAP_CRC_3: return 3;
      PMAP_CRC_7: return 7;
      PMAP_CRC_8: return 8;
      default: return 32;
    endcase
  endfunction

  // Every profile must have sent IR, IR-DYN and compressed packets, the last of each frame
  // shape, with the kind and version byte of its profile. Over its two versions each kind must
  // have sent IR and IR-DYN with CRC-8 and CRC-32 and compressed formats with CRC-3, 7 and 8.
  function automatic void kinds_check_coverage(ctx_packet packets[$]);
    int types[string];
    int formats[string];
    bit shapes[string];
    bit kind_widths[string];
    foreach (packets[i]) begin
      ctx_packet packet;
      int unsigned profile;
      pmap_profile_t expected;
      pmap_format_t format;
      string key;
      int length;
      packet = packets[i];
      if (!packet.delivered || packet.packet_type() < 0) continue;
      profile = kinds_frame_profile(packet.original);
      expected = kinds_profile(profile);
      key = $sformatf("%0d %0d", profile, packet.packet_type());
      types[key] = types.exists(key) ? types[key] + 1 : 1;
      format = kinds_format(int'(packet.meta.format));
      kind_widths[$sformatf("%0d %0d %0d", expected.kind, packet.packet_type(),
                            crc_bits_of(format.crc))] = 1'b1;
      if (packet.packet_type() != int'(PMAP_PACKET_COMPRESSED)) begin
        check(packet.out.size() > 3 && packet.out[3][7:5] == {expected.kind, expected.ipv6},
              $sformatf("%s: packet type %0d with kind and version byte %02h, its profile is %s",
                        packet.name(), packet.packet_type(),
                        packet.out.size() > 3 ? packet.out[3] : 8'h00, kinds_profile_name(profile)));
        continue;
      end
      check(expected.format_mask[packet.meta.format],
            $sformatf("%s: format %0d is outside the mask of %s", packet.name(),
                      packet.meta.format, kinds_profile_name(profile)));
      key = $sformatf("%0d %0d", profile, packet.meta.format);
      formats[key] = formats.exists(key) ? formats[key] + 1 : 1;

      // a frame is padded when its IP packet ends before the frame does
      length = expected.ipv6 ? 40 + int'(frame_word(packet.original, 4)) :
          int'(frame_word(packet.original, 2));
      if (length < packet.original.data.size()) key = "padded";
      else if (packet.original.data.size() > int'(WINDOW_BYTES)) key = "long";
      else key = "exact";
      shapes[$sformatf("%0d %s", profile, key)] = 1'b1;
    end

    foreach (KINDS_PROFILES[i]) begin
      int unsigned profile;
      int count[3];
      string text;
      profile = KINDS_PROFILES[i];
      for (int t = 0; t < 3; t++) begin
        string key;
        key = $sformatf("%0d %0d", profile, t);
        count[t] = types.exists(key) ? types[key] : 0;
      end
      text = "";
      for (int f = 0; f < FORMATS; f++) begin
        string key;
        key = $sformatf("%0d %0d", profile, f);
        if (formats.exists(key)) text = {text, $sformatf(" %0d:%0d", f, formats[key])};
      end
      $display("INFO kinds: %s IR %0d, IR-DYN %0d, compressed %0d (format:count%s)",
               kinds_profile_name(profile), count[PMAP_PACKET_IR], count[PMAP_PACKET_IR_DYN],
               count[PMAP_PACKET_COMPRESSED], text);
      check(count[PMAP_PACKET_IR] > 0 && count[PMAP_PACKET_IR_DYN] > 0 &&
            count[PMAP_PACKET_COMPRESSED] > 0,
            $sformatf("%s sent %0d IR, %0d IR-DYN and %0d compressed, expected each",
                      kinds_profile_name(profile), count[PMAP_PACKET_IR],
                      count[PMAP_PACKET_IR_DYN], count[PMAP_PACKET_COMPRESSED]));
      check(shapes.exists($sformatf("%0d exact", profile)) &&
            shapes.exists($sformatf("%0d padded", profile)) &&
            shapes.exists($sformatf("%0d long", profile)),
            $sformatf("%s did not send exact, padded and long frames in compressed formats",
                      kinds_profile_name(profile)));
    end

    // packet type and CRC width
    for (int kind = 0; kind <= int'(PMAP_KIND_UDP_RTP); kind++) begin
      string wanted[$];
      wanted = '{"0 3", "0 7", "0 8", "1 8", "1 32", "2 8", "2 32"};
      foreach (wanted[i])
        check(kind_widths.exists($sformatf("%0d %s", kind, wanted[i])),
              $sformatf("kind %0d sent no packet of type and CRC width %s", kind, wanted[i]));
    end
  endfunction

  task automatic test_ctx_kinds();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_start("ctx_kinds", frames);
    program_kinds();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60 + rng.below(30), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());
    kinds_check_coverage(packets);
  endtask
