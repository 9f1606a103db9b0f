  `include "../common/pmap_programs.svh"

  // carriers of the context programme
  localparam int unsigned CARRIER_COMPRESS = 20;
  localparam int unsigned CARRIER_DECOMPRESS = 21;
  localparam int unsigned CARRIER_EDGE = 22;
  localparam int unsigned CARRIER_REFRESH = 23;
  localparam int unsigned CARRIER_REPAIR = 24;

  // profiles
  localparam int unsigned PROFILE_VOICE = 1;
  localparam int unsigned PROFILE_WIDE = 2;
  localparam int unsigned PROFILE_EDGE = 3;
  localparam int unsigned PROFILE_REFRESH = 4;
  localparam int unsigned PROFILE_REPAIR = 5;

  localparam int unsigned VOICE_WINDOW = 16;
  localparam int unsigned EDGE_WINDOW = 1;
  localparam int unsigned REFRESH_WINDOW = 2;
  localparam int unsigned REFRESH_INTERVAL = 7;
  localparam int unsigned REPAIR_WINDOW = 2;
  localparam int unsigned VOICE_STRIDE = 160;
  localparam int unsigned WIDE_STRIDE = 320;
  localparam int unsigned CONTEXT_TIMEOUT = 1000;
  localparam int unsigned COMPRESS_GROWTH = 16;
  localparam int unsigned DECOMPRESS_GROWTH = 64;

  // destination ports 0x7000 to 0x7FFF of the compressing carrier take the wide profile
  localparam logic [15:0] WIDE_PORT_BASE = 16'h7000;
  localparam logic [15:0] WIDE_PORT_MASK = 16'hF000;

  // classifier entries, ahead of the catch-all
  localparam int unsigned CLASS_WIDE = 6;
  localparam int unsigned CLASS_VOICE_COMPRESS = 7;
  localparam int unsigned CLASS_DECOMPRESS = 8;
  localparam int unsigned CLASS_EDGE = 9;
  localparam int unsigned CLASS_REFRESH = 10;
  localparam int unsigned CLASS_REPAIR = 11;

  // compressed headers: a layer of no length whose type byte picks the next step; an IR's
  // prefix is skipped and its embedded headers parse from the strict start state
  localparam int unsigned PARSE_START_COMP = 4;
  localparam int unsigned PARSE_STATE_COMP_TYPE = 8;
  localparam int unsigned PARSER_ENTRY_COMP = 13;

  // format table
  localparam int unsigned FORMAT_IR = 0;
  localparam int unsigned FORMAT_IR_DYN = 1;
  localparam int unsigned FORMAT_IR_WIDE = 2;
  localparam int unsigned FORMAT_IR_DYN_WIDE = 3;

  function automatic pmap_format_t context_format(int unsigned index);
    case (index)
      FORMAT_IR: return pmap_header_format(PMAP_PACKET_IR, PMAP_CRC_8);
      FORMAT_IR_DYN: return pmap_header_format(PMAP_PACKET_IR_DYN, PMAP_CRC_8);
      FORMAT_IR_WIDE: return pmap_header_format(PMAP_PACKET_IR, PMAP_CRC_32);
      FORMAT_IR_DYN_WIDE: return pmap_header_format(PMAP_PACKET_IR_DYN, PMAP_CRC_32);
      4: return pmap_compressed_format(4, 0, PMAP_CRC_3, 1'b0, 1'b0, 1'b0);
      5: return pmap_compressed_format(4, 0, PMAP_CRC_7, 1'b1, 1'b0, 1'b0);
      6: return pmap_compressed_format(6, 0, PMAP_CRC_7, 1'b1, 1'b0, 1'b0);
      7: return pmap_compressed_format(8, 0, PMAP_CRC_8, 1'b1, 1'b0, 1'b0);
      8: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b0, 1'b0);
      9: return pmap_compressed_format(6, 0, PMAP_CRC_7, 1'b1, 1'b0, 1'b1);
      10: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b0, 1'b1);
      11: return pmap_compressed_format(16, 32, PMAP_CRC_8, 1'b1, 1'b0, 1'b1);
      12: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b1, 1'b0);
      13: return pmap_compressed_format(8, 8, PMAP_CRC_8, 1'b1, 1'b1, 1'b1);
      14: return pmap_compressed_format(16, 32, PMAP_CRC_8, 1'b1, 1'b1, 1'b1);
      default: return pmap_compressed_format(8, 0, PMAP_CRC_8, 1'b1, 1'b0, 1'b1);
    endcase
  endfunction

  function automatic logic [15:0] format_mask(int unsigned indices[$]);
    logic [15:0] mask;
    mask = '0;
    foreach (indices[i]) mask[indices[i]] = 1'b1;
    return mask;
  endfunction

  function automatic pmap_profile_t context_profile(int unsigned index);
    pmap_profile_t profile;
    profile = '{default: '0};
    profile.kind = PMAP_KIND_UDP_RTP;
    profile.timeout = 23'(CONTEXT_TIMEOUT);
    profile.stride = 16'(VOICE_STRIDE);
    profile.max_header = 8'd64;
    profile.max_packet = 16'd1600;
    profile.ir_format = 4'(FORMAT_IR);
    profile.ir_dyn_format = 4'(FORMAT_IR_DYN);
    profile.min_sn_width = 5'd4;
    profile.min_ts_width = 5'd4;
    case (index)
      PROFILE_VOICE: begin
        profile.loss_window = 5'(VOICE_WINDOW);
        profile.format_mask = format_mask('{4, 5, 6, 7, 9, 12, 13, 14, 15});
      end
      PROFILE_WIDE: begin
        profile.loss_window = 5'(VOICE_WINDOW);
        profile.stride = 16'(WIDE_STRIDE);
        profile.ir_format = 4'(FORMAT_IR_WIDE);
        profile.ir_dyn_format = 4'(FORMAT_IR_DYN_WIDE);
        profile.format_mask = format_mask('{8, 10, 11, 12, 13, 14});
      end
      PROFILE_EDGE: begin
        profile.loss_window = 5'(EDGE_WINDOW);
        profile.format_mask = format_mask('{4, 6, 7, 11});
      end
      PROFILE_REFRESH: begin
        profile.loss_window = 5'(REFRESH_WINDOW);
        profile.refresh_packets = 16'(REFRESH_INTERVAL);
        profile.format_mask = format_mask('{4, 5, 6, 7, 9, 12, 13, 14, 15});
      end
      default: begin
        profile.loss_window = 5'(REPAIR_WINDOW);
        profile.format_mask = format_mask('{7, 12, 13, 14, 15});
      end
    endcase
    return profile;
  endfunction

  task automatic write_words(logic [AXIL_ADDR_W-1:0] base, int words, logic [255:0] raw);
    for (int w = 0; w < words; w++) axil_write(base + AXIL_ADDR_W'(4 * w), raw[32*w+:32]);
  endtask

  // compression on carriers 20 and 22 to 24, decompression on carrier 21, then commit
  task automatic program_context();
    class_key_t key;
    class_key_t mask;

    write_parser_entry(PARSER_ENTRY_COMP, parser_rule(1'b1, PARSE_START_COMP, 16'h8000, 16'h8000,
                       LAYER_COMP, LEN_FIXED, 0, PARSE_STATE_COMP_TYPE, 2));
    write_parser_entry(PARSER_ENTRY_COMP + 1, parser_rule(1'b1, PARSE_STATE_COMP_TYPE, 16'h8000,
                       16'hC000, LAYER_NONE, LEN_FIXED, 16, PARSE_START_STRICT, 16));
    write_parser_entry(PARSER_ENTRY_COMP + 2, parser_rule(1'b1, PARSE_STATE_COMP_TYPE, 16'h0000,
                       16'h0000, LAYER_NONE, LEN_FIXED, 0, PARSE_END, 0));

    for (int width = 0; width < CRC_WIDTHS; width++)
      write_words(REG_CRC_BASE + AXIL_ADDR_W'(width * CRC_STRIDE), CRC_REG_WORDS,
                  256'(pmap_crc_example(2'(width))));
    for (int f = 0; f < FORMATS; f++)
      write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(f * FORMAT_STRIDE), FORMAT_WORDS,
                  256'(pmap_format_word(context_format(f))));
    for (int p = PROFILE_VOICE; p <= PROFILE_REPAIR; p++)
      write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(p * PROFILE_STRIDE), PROFILE_WORDS,
                  256'(pmap_profile_word(context_profile(p))));

    write_carrier(CARRIER_COMPRESS, carrier_word(1'b1, MODE_COMPRESS, PROFILE_VOICE,
                                                 PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_DECOMPRESS, carrier_word(1'b1, MODE_DECOMPRESS, PROFILE_VOICE,
                                                   PARSE_START_COMP, DECOMPRESS_GROWTH));
    write_carrier(CARRIER_EDGE, carrier_word(1'b1, MODE_COMPRESS, PROFILE_EDGE,
                                             PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_REFRESH, carrier_word(1'b1, MODE_COMPRESS, PROFILE_REFRESH,
                                                PARSE_START_STRICT, COMPRESS_GROWTH));
    write_carrier(CARRIER_REPAIR, carrier_word(1'b1, MODE_COMPRESS, PROFILE_REPAIR,
                                               PARSE_START_STRICT, COMPRESS_GROWTH));

    // voice over IPv4 and UDP on the compressing carriers
    key = '0;
    mask = '0;
    key.protocol = 8'd17;
    mask.protocol = '1;
    mask.ip_version6 = 1'b1;
    mask.carrier = '1;
    key.carrier = CARRIER_W'(CARRIER_COMPRESS);
    key.dst_port = WIDE_PORT_BASE;
    mask.dst_port = WIDE_PORT_MASK;
    write_class_entry(CLASS_WIDE, key, mask, 1'b1, MODE_COMPRESS, PROFILE_WIDE);
    key.dst_port = '0;
    mask.dst_port = '0;
    write_class_entry(CLASS_VOICE_COMPRESS, key, mask, 1'b1, MODE_COMPRESS, PROFILE_VOICE);
    key.carrier = CARRIER_W'(CARRIER_EDGE);
    write_class_entry(CLASS_EDGE, key, mask, 1'b1, MODE_COMPRESS, PROFILE_EDGE);
    key.carrier = CARRIER_W'(CARRIER_REFRESH);
    write_class_entry(CLASS_REFRESH, key, mask, 1'b1, MODE_COMPRESS, PROFILE_REFRESH);
    key.carrier = CARRIER_W'(CARRIER_REPAIR);
    write_class_entry(CLASS_REPAIR, key, mask, 1'b1, MODE_COMPRESS, PROFILE_REPAIR);

    // a compressed header has no IP layer, so the carrier alone selects decompression
    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_DECOMPRESS);
    mask.carrier = '1;
    write_class_entry(CLASS_DECOMPRESS, key, mask, 1'b1, MODE_DECOMPRESS, PROFILE_VOICE);

    commit_tables();
  endtask

  // one frame the context tests send, and what came of it
  /* verilator lint_off DECLFILENAME */
  class ctx_packet;
    pmap_frame    frame;
    pmap_frame    original;
    int           index;
    int           order;
    longint       admit_cycle;
    bit           entered;
    bit           released;
    bit           dropped;
    bit           delivered;
    byte unsigned out[$];
    meta_t        meta;
    ctx_packet    peer;
    bit           withheld;

    function new(pmap_frame sent, pmap_frame source);
      frame = sent;
      original = source;
      index = -1;
      order = -1;
      admit_cycle = -1;
      entered = 1'b0;
      released = 1'b0;
      dropped = 1'b0;
      delivered = 1'b0;
      meta = '0;
      peer = null;
      withheld = 1'b0;
    endfunction

    function string name();
      return $sformatf("%s[%0d] port %0d", original.case_name, original.case_index, frame.port);
    endfunction

    function bit same_as_original();
      if (out.size() != original.data.size()) return 1'b0;
      foreach (out[i]) if (out[i] != original.data[i]) return 1'b0;
      return 1'b1;
    endfunction

    // packet type of a compressed header at the start of the frame, -1 for a plain frame
    function int packet_type();
      if (out.size() < 3 || !out[0][7]) return -1;
      return int'(out[2][7:6]);
    endfunction

    function int wire_cid();
      if (out.size() < 2 || !out[0][7]) return -1;
      return int'({out[0][6:0], out[1]});
    endfunction

    function int first_difference();
      int length;
      length = out.size() < original.data.size() ? out.size() : original.data.size();
      for (int i = 0; i < length; i++) if (out[i] != original.data[i]) return i;
      return length;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // tracking runs beside the scoreboard and uses only the ports and observation points
  bit           ctx_tracking = 1'b0;
  bit           ctx_stream = 1'b0;
  bit           ctx_mixed = 1'b0;
  bit           ctx_loop_ahead = 1'b0;
  ctx_packet    ctx_waiting[PORTS][$];
  ctx_packet    ctx_flying[PORTS][$];
  ctx_packet    ctx_leaving[PORTS][$];
  ctx_packet    ctx_order[$];
  ctx_packet    ctx_fed[$];
  byte unsigned ctx_beats[PORTS][$];
  meta_t        ctx_first_meta[PORTS];
  bit           ctx_in_frame[PORTS];
  bit           ctx_withhold[int];

  function automatic ctx_packet ctx_send(pmap_frame frame, pmap_frame original);
    ctx_packet packet;
    packet = new(frame, original);
    tx_queue[frame.port].push_back(frame);
    ctx_waiting[frame.port].push_back(packet);
    return packet;
  endfunction

  // A far end answers while its own port still has frames to send, so a frame coming back goes
  // out ahead of the frames not yet started on that port, behind others that came back before it.
  function automatic ctx_packet ctx_send_ahead(pmap_frame frame, pmap_frame original);
    ctx_packet packet;
    int unsent;
    int first;
    int ahead;
    packet = new(frame, original);
    unsent = tx_queue[frame.port].size();
    first = ctx_waiting[frame.port].size() - unsent;
    ahead = 0;
    while (ahead < unsent && ctx_waiting[frame.port][first+ahead].frame !=
           ctx_waiting[frame.port][first+ahead].original)
      ahead++;
    tx_queue[frame.port].insert(ahead, frame);
    ctx_waiting[frame.port].insert(first + ahead, packet);
    return packet;
  endfunction

  // Far ends by compressing carrier, as the carrier in bits 7:0 and the direction in bit 8. With
  // none set every frame goes on to the decompressing carrier on port 1.
  int           ctx_far_end[int];

  function automatic bit ctx_feeds(ctx_packet packet);
    if (ctx_far_end.size() == 0) return packet.frame.carrier != CARRIER_DECOMPRESS;
    return packet.frame == packet.original && ctx_far_end.exists(int'(packet.frame.carrier));
  endfunction

  // a delivered compressed frame goes on to its far end, on the other port
  function automatic void ctx_feed(ctx_packet packet);
    pmap_frame frame;
    byte unsigned data[];
    int port;
    int far;
    port = 1;
    far = int'(CARRIER_DECOMPRESS) | 256;
    if (ctx_far_end.size() != 0) begin
      port = 1 - int'(packet.frame.port);
      far = ctx_far_end[int'(packet.frame.carrier)];
    end
    data = new[packet.out.size()];
    foreach (packet.out[i]) data[i] = packet.out[i];
    frame = new(port, far & 255, far[8], 0, data, packet.original.case_name,
                packet.original.case_index);
    packet.peer = ctx_send(frame, packet.original);
    ctx_fed.push_back(packet);
  endfunction

  function automatic void ctx_admit(int port);
    ctx_packet packet;
    if (ctx_waiting[port].size() == 0) return;
    packet = ctx_waiting[port].pop_front();
    packet.entered = 1'b1;
    packet.admit_cycle = enabled_cycle;
    packet.order = ctx_order.size();
    ctx_order.push_back(packet);
    ctx_flying[port].push_back(packet);
  endfunction

  function automatic void ctx_release(int port, bit drop);
    ctx_packet packet;
    if (ctx_flying[port].size() == 0) return;
    packet = ctx_flying[port].pop_front();
    packet.released = 1'b1;
    packet.dropped = drop;
    if (!drop) ctx_leaving[port].push_back(packet);
  endfunction

  function automatic void ctx_egress(int port);
    ctx_packet packet;
    if (!ctx_in_frame[port]) begin
      ctx_first_meta[port] = egress_tuser[port].meta;
      ctx_beats[port].delete();
      ctx_in_frame[port] = 1'b1;
    end
    for (int b = 0; b < BEAT_BYTES; b++)
      if (egress_tkeep[port][b]) ctx_beats[port].push_back(egress_tdata[port][8*b+:8]);
    if (!egress_tlast[port]) return;
    ctx_in_frame[port] = 1'b0;
    if (ctx_leaving[port].size() == 0) return;
    packet = ctx_leaving[port].pop_front();
    packet.out = ctx_beats[port];
    packet.meta = ctx_first_meta[port];
    packet.meta.length_mismatch = egress_tuser[port].meta.length_mismatch;
    packet.delivered = 1'b1;
    if (ctx_mixed) mixed_delivered(packet);
    else if (ctx_stream && ctx_feeds(packet)) begin
      if (ctx_withhold.exists(packet.index) | modes_lose(packet)) packet.withheld = 1'b1;
      else ctx_feed(packet);
    end
  endfunction

  always @(posedge clk) begin : ctx_tracker
    if (rst_n && ctx_tracking) begin
      if (probe_pipe_en && probe_admit_valid) ctx_admit(int'(probe_admit_port));
      if (probe_pipe_en && probe_release_valid)
        ctx_release(int'(probe_release_port), probe_release_drop);
      for (int p = 0; p < PORTS; p++) if (egress_tvalid[p] && egress_tready[p]) ctx_egress(p);
    end
  end

  function automatic void ctx_clear();
    for (int p = 0; p < PORTS; p++) begin
      ctx_waiting[p].delete();
      ctx_flying[p].delete();
      ctx_leaving[p].delete();
      ctx_beats[p].delete();
      ctx_in_frame[p] = 1'b0;
    end
    ctx_order.delete();
    ctx_fed.delete();
    ctx_withhold.delete();
    ctx_far_end.delete();
  endfunction

  // fields of an IPv4/UDP/RTP frame as sent
  function automatic int ip_header_bytes(pmap_frame frame);
    return 4 * int'(frame.data[0][3:0]);
  endfunction

  function automatic logic [15:0] frame_word(pmap_frame frame, int index);
    return {frame.data[index], frame.data[index+1]};
  endfunction

  function automatic logic [31:0] rtp_ssrc(pmap_frame frame);
    int at;
    at = ip_header_bytes(frame) + 8;
    return {frame_word(frame, at + 8), frame_word(frame, at + 10)};
  endfunction

  function automatic logic [15:0] rtp_sequence(pmap_frame frame);
    return frame_word(frame, ip_header_bytes(frame) + 10);
  endfunction

  function automatic logic [15:0] ip_id_offset(pmap_frame frame);
    return frame_word(frame, 4) - rtp_sequence(frame);
  endfunction

  // the frames of a case on the compressing side; a packet's index is its line in the case and
  // selects it for withholding
  task automatic ctx_start(string name, ref pmap_frame frames[$]);
    load_case(name, frames);
    program_context();
    ctx_clear();
    ctx_tracking = 1'b1;
  endtask

  function automatic void ctx_queue(pmap_frame frames[$], ref ctx_packet packets[$]);
    foreach (frames[i]) begin
      packets.push_back(ctx_send(frames[i], frames[i]));
      packets[i].index = i;
    end
  endfunction

  // the compressed frames in admission order into port 1, all at once
  task automatic ctx_feed_in_order();
    foreach (ctx_order[i]) begin
      ctx_packet packet;
      packet = ctx_order[i];
      if (!ctx_feeds(packet) || !packet.delivered) continue;
      if (ctx_withhold.exists(packet.index)) packet.withheld = 1'b1;
      else ctx_feed(packet);
    end
    tx_enable = '{1'b1, 1'b1};
    drain(400000);
  endtask

  // every compressing-side packet was compressed, and every frame fed back is the original
  function automatic int ctx_check_compressed(ctx_packet packets[$]);
    int misses;
    misses = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      packet = packets[i];
      if (!packet.delivered) begin
        $display("MISS %s: not delivered on egress (dropped %0b)", packet.name(), packet.dropped);
        misses++;
      end else if (packet.meta.mode != MODE_COMPRESS || packet.meta.reason != REASON_NONE ||
                   packet.packet_type() < 0) begin
        $display("MISS %s: left with mode %s reason %s, first byte %02h, expected compressed",
                 packet.name(), packet.meta.mode.name(), packet.meta.reason.name(),
                 packet.out.size() != 0 ? packet.out[0] : 8'h00);
        misses++;
      end else if (packet.wire_cid() != int'(packet.meta.ctx_id) || !packet.meta.ctx_valid) begin
        $display("MISS %s: CID %0d on the wire, meta context %0d valid %0b", packet.name(),
                 packet.wire_cid(), packet.meta.ctx_id, packet.meta.ctx_valid);
        misses++;
      end
    end
    check(misses == 0, $sformatf("%0d compressing-side packets missed", misses));
    return misses;
  endfunction

  function automatic bit ctx_reconstructed(ctx_packet packet);
    ctx_packet peer;
    peer = packet.peer;
    return peer != null && peer.delivered && peer.meta.mode == MODE_DECOMPRESS &&
        peer.same_as_original();
  endfunction

  function automatic void ctx_report_peer(ctx_packet packet);
    ctx_packet peer;
    peer = packet.peer;
    if (peer == null) $display("MISS %s: never fed to port 1", packet.name());
    else if (!peer.released) $display("MISS %s: fed to port 1 and never released", packet.name());
    else if (peer.dropped) $display("MISS %s: dropped on port 1", packet.name());
    else if (!peer.delivered) $display("MISS %s: port 1 egress incomplete", packet.name());
    else if (peer.meta.mode != MODE_DECOMPRESS)
      $display("MISS %s: port 1 left it with mode %s reason %s", packet.name(),
               peer.meta.mode.name(), peer.meta.reason.name());
    else
      $display("MISS %s: port 1 rebuilt %0d bytes, original %0d, first difference at byte %0d",
               packet.name(), peer.out.size(), packet.original.data.size(),
               peer.first_difference());
  endfunction

  // byte-for-byte loopback check of every fed packet
  function automatic int ctx_check_loopback();
    int misses;
    misses = 0;
    foreach (ctx_fed[i]) begin
      if (ctx_reconstructed(ctx_fed[i])) continue;
      ctx_report_peer(ctx_fed[i]);
      misses++;
    end
    check(ctx_fed.size() != 0, "no compressed frame was fed back to port 1");
    check(misses == 0, $sformatf("%0d of %0d frames fed back were not rebuilt to the original",
                                 misses, ctx_fed.size()));
    $display("INFO loopback: %0d of %0d frames rebuilt to the original", ctx_fed.size() - misses,
             ctx_fed.size());
    return misses;
  endfunction

  task automatic read_port_counter(int port, port_counter_e index, output logic [31:0] value);
    axil_read(REG_PORT_COUNTER_BASE + AXIL_ADDR_W'(port * PORT_COUNTER_STRIDE + 4 * int'(index)),
              value);
  endtask

  // tests

  task automatic test_ctx_loopback();
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_start("ctx_voice", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 60 + rng.below(30), 8);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));
    void'(ctx_check_loopback());
  endtask

  // two flows alternate between the ports on one carrier, so one context takes packets from
  // both ports in consecutive cycles
  task automatic test_ctx_both_ports();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int seen[logic [31:0]];
    int cid[logic [31:0]];
    int adjacent;
    ctx_start("ctx_both_ports", frames);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));

    // a new context sends L IRs in admission order, whichever port carries them
    adjacent = 0;
    foreach (ctx_order[i]) begin
      ctx_packet packet;
      logic [31:0] flow;
      int expected;
      packet = ctx_order[i];
      flow = rtp_ssrc(packet.original);
      if (!seen.exists(flow)) seen[flow] = 0;
      expected = seen[flow] < int'(VOICE_WINDOW) ? int'(PMAP_PACKET_IR) :
          int'(PMAP_PACKET_COMPRESSED);
      if (packet.delivered) begin
        check(packet.packet_type() == expected,
              $sformatf("%s is packet %0d of its flow in admission order and has type %0d, expected %0d",
                        packet.name(), seen[flow], packet.packet_type(), expected));
        if (!cid.exists(flow)) cid[flow] = packet.wire_cid();
        check(packet.wire_cid() == cid[flow],
              $sformatf("%s carries CID %0d, its flow started with %0d", packet.name(),
                        packet.wire_cid(), cid[flow]));
      end
      if (i > 0 && ctx_order[i-1].frame.port != packet.frame.port &&
          packet.admit_cycle == ctx_order[i-1].admit_cycle + 1 &&
          rtp_ssrc(ctx_order[i-1].original) == flow)
        adjacent++;
      seen[flow]++;
    end
    $display("INFO both ports: %0d packets of one context admitted in the cycle after the other port's",
             adjacent);
    check(adjacent >= 16, $sformatf("only %0d same-context admissions in consecutive cycles", adjacent));

    ctx_feed_in_order();
    void'(ctx_check_loopback());
  endtask

  // With a loss window of one the conservative range is the previous packet alone, so k bits
  // with p = -1 reach exactly 2**k packets ahead. The first allowed format whose k_sn reaches
  // the jump is expected.
  function automatic int edge_format(int jump);
    pmap_profile_t profile;
    profile = context_profile(PROFILE_EDGE);
    for (int f = 0; f < FORMATS; f++) begin
      pmap_format_t format;
      format = context_format(f);
      if (!profile.format_mask[f] || format.packet_type != PMAP_PACKET_COMPRESSED) continue;
      if (format.k_sn < profile.min_sn_width) continue;
      if (jump >= 1 && jump <= (1 << format.k_sn)) return f;
    end
    return -1;
  endfunction

  task automatic test_ctx_sn_wrap();
    pmap_frame frames[$];
    ctx_packet packets[$];
    logic [15:0] last[logic [31:0]];
    bit wrapped[int];
    ctx_start("ctx_sn_wrap", frames);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));

    foreach (packets[i]) begin
      ctx_packet packet;
      logic [31:0] flow;
      logic [15:0] number;
      int jump;
      packet = packets[i];
      flow = rtp_ssrc(packet.original);
      number = rtp_sequence(packet.original);
      if (!packet.delivered) continue;
      if (!last.exists(flow)) begin
        check(packet.packet_type() == int'(PMAP_PACKET_IR),
              $sformatf("%s learns its context and has type %0d", packet.name(),
                        packet.packet_type()));
      end else begin
        jump = int'(16'(number - last[flow]));
        check(packet.packet_type() == int'(PMAP_PACKET_COMPRESSED) &&
              int'(packet.meta.format) == edge_format(jump),
              $sformatf("%s: sequence number %04h after %04h (jump %0d) sent type %0d format %0d, expected format %0d",
                        packet.name(), number, last[flow], jump, packet.packet_type(),
                        packet.meta.format, edge_format(jump)));
        if (number < last[flow]) wrapped[jump] = 1'b1;
      end
      last[flow] = number;
    end
    for (int k = 4; k <= 8; k += 2)
      check(wrapped.exists(1 << k), $sformatf("no wrap through 65535 by a jump of exactly 2**%0d", k));

    ctx_feed_in_order();
    void'(ctx_check_loopback());
    foreach (ctx_fed[i]) begin
      ctx_packet peer;
      peer = ctx_fed[i].peer;
      if (peer != null && peer.delivered)
        check(peer.meta.crc_outcome == CRC_PASS,
              $sformatf("%s decompressed with CRC outcome %s, expected the primary decode",
                        peer.name(), peer.meta.crc_outcome.name()));
    end
  endtask

  // keys that fill one key's four locations and the stash; the expected context of each frame
  // comes from the case's own file
  task automatic test_ctx_no_room();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int expected[$];
    int descriptor;
    int no_room;
    int learned;
    int taken[int];
    string line;
    logic [31:0] value;
    ctx_start("ctx_no_room", frames);

    descriptor = $fopen({case_folder, "/ctx_no_room_expect.txt"}, "r");
    if (descriptor == 0) begin
      fail("cannot read ctx_no_room_expect.txt");
      return;
    end
    while ($fgets(line, descriptor) != 0) begin
      int index;
      string word;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s", index, word) != 2 || index != expected.size()) begin
        fail($sformatf("bad line in ctx_no_room_expect.txt: %s", line));
        break;
      end
      expected.push_back(word == "no_room" ? -1 : word.atoi());
    end
    $fclose(descriptor);
    check(expected.size() == frames.size(),
          $sformatf("%0d expected contexts for %0d frames", expected.size(), frames.size()));

    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(400000);

    no_room = 0;
    learned = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      packet = packets[i];
      if (i >= expected.size()) break;
      if (!packet.delivered) begin
        $display("MISS %s: not delivered", packet.name());
        check(1'b0, "frame not delivered");
        continue;
      end
      if (expected[i] < 0) begin
        no_room++;
        check(packet.meta.mode == MODE_PASS && packet.meta.reason == REASON_PASS_NO_ROOM &&
              !packet.meta.ctx_valid && packet.same_as_original(),
              $sformatf("%s finds no room and left with mode %s reason %s, unchanged %0b",
                        packet.name(), packet.meta.mode.name(), packet.meta.reason.name(),
                        packet.same_as_original()));
      end else begin
        if (!taken.exists(expected[i])) learned++;
        taken[expected[i]] = 1;
        check(packet.meta.mode == MODE_COMPRESS && packet.meta.ctx_valid &&
              int'(packet.meta.ctx_id) == expected[i],
              $sformatf("%s left with mode %s reason %s context %0d (valid %0b), expected context %0d",
                        packet.name(), packet.meta.mode.name(), packet.meta.reason.name(),
                        packet.meta.ctx_id, packet.meta.ctx_valid, expected[i]));
      end
    end
    $display("INFO no room: %0d contexts learned (%0d in the stash of %0d), %0d frames without room",
             learned, STASH_DEPTH, STASH_DEPTH, no_room);

    read_port_counter(0, CNT_PASS_NO_ROOM, value);
    check(value == 32'(no_room), $sformatf("CNT_PASS_NO_ROOM %0d, expected %0d", value, no_room));
    read_port_counter(0, CNT_LEARN, value);
    check(value == 32'(learned), $sformatf("CNT_LEARN %0d, expected %0d", value, learned));
    axil_read(REG_IRQ_STATUS, value);
    check(value[IRQ_NO_ROOM_BIT], $sformatf("IRQ_STATUS %02h without no_room", value));
  endtask

  // packet j after learning is an IR exactly when j is a multiple of N, or while the first L
  // IRs of the new context go out
  task automatic test_ctx_refresh_count();
    pmap_frame frames[$];
    ctx_packet packets[$];
    int count[logic [31:0]];
    int refreshes;
    ctx_start("ctx_refresh", frames);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));

    refreshes = 0;
    foreach (packets[i]) begin
      ctx_packet packet;
      logic [31:0] flow;
      int j;
      bit refresh;
      packet = packets[i];
      flow = rtp_ssrc(packet.original);
      j = count.exists(flow) ? count[flow] : 0;
      count[flow] = j + 1;
      refresh = j % int'(REFRESH_INTERVAL) == 0 || j < int'(REFRESH_WINDOW);
      if (!packet.delivered) continue;
      if (refresh && j >= int'(REFRESH_WINDOW)) refreshes++;
      check((packet.packet_type() == int'(PMAP_PACKET_IR)) == refresh,
            $sformatf("%s is packet %0d after learning with N %0d and has type %0d",
                      packet.name(), j, REFRESH_INTERVAL, packet.packet_type()));
    end
    $display("INFO refresh: %0d refresh IRs checked over %0d flows", refreshes, count.size());

    ctx_feed_in_order();
    void'(ctx_check_loopback());

    // then every profile kind over both IP versions
    refresh_count_kinds();
  endtask

  localparam int unsigned LOSS_BURST_MAX = 15;
  localparam int unsigned LOSS_SETTLE = 20;

  // per flow, runs of 10 to 49 delivered packets between bursts of 1 to 15 lost ones, after the
  // first packets of the flow
  task automatic test_ctx_loss_bursts();
    pmap_frame frames[$];
    ctx_packet packets[$];
    pmap_random loss;
    int position[logic [31:0]];
    int next_burst[logic [31:0]];
    int burst_left[logic [31:0]];
    bit after_burst[logic [31:0]];
    bit following[int];
    int bursts;
    int lost;
    int total;
    int rebuilt;
    ctx_start("ctx_voice", frames);
    loss = new(longint'(seed) * 7919 + 17);
    bursts = 0;
    lost = 0;
    foreach (frames[i]) begin
      logic [31:0] flow;
      flow = rtp_ssrc(frames[i]);
      if (!position.exists(flow)) begin
        position[flow] = 0;
        next_burst[flow] = int'(LOSS_SETTLE) + int'(loss.below(30));
        burst_left[flow] = 0;
        after_burst[flow] = 1'b0;
      end
      if (burst_left[flow] == 0 && position[flow] == next_burst[flow]) begin
        burst_left[flow] = 1 + int'(loss.below(LOSS_BURST_MAX));
        bursts++;
      end
      if (burst_left[flow] > 0) begin
        ctx_withhold[i] = 1'b1;
        lost++;
        burst_left[flow]--;
        if (burst_left[flow] == 0) begin
          next_burst[flow] = position[flow] + 10 + int'(loss.below(40));
          after_burst[flow] = 1'b1;
        end
      end else if (after_burst[flow]) begin
        following[i] = 1'b1;
      end
      position[flow]++;
    end

    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 70 + rng.below(25), 6);
    ctx_stream = 1'b1;
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(1000000);
    void'(ctx_check_compressed(packets));

    // admission on port 0 follows case order, so order and case index agree
    total = 0;
    rebuilt = 0;
    foreach (packets[i]) begin
      if (!following.exists(i)) continue;
      total++;
      if (ctx_reconstructed(packets[i])) rebuilt++;
      else ctx_report_peer(packets[i]);
    end
    $display("INFO loss bursts: %0d bursts of 1 to %0d packets (%0d lost) over %0d flows, %0d of %0d following packets rebuilt (%0.2f%%)",
             bursts, LOSS_BURST_MAX, lost, position.size(), rebuilt, total,
             total == 0 ? 0.0 : 100.0 * real'(rebuilt) / real'(total));
    check(total > 0 && 100 * rebuilt >= 99 * total,
          $sformatf("%0d of %0d packets after a loss burst rebuilt, fewer than 99%%", rebuilt, total));
  endtask

  // An IP ID offset that moves A to B and back to A, with the L packets that carry the return
  // lost, leaves the decompressor holding B with A as its previous offset. The next packet then
  // passes only on the stride correction candidate, and the one behind it on the primary.
  task automatic test_ctx_repair_last();
    pmap_frame frames[$];
    ctx_packet packets[$];
    logic [15:0] offset[logic [31:0]];
    logic [15:0] previous[logic [31:0]];
    bit moved[logic [31:0]];
    int repaired[$];
    logic [31:0] value;
    ctx_start("ctx_repair", frames);
    foreach (frames[i]) begin
      logic [31:0] flow;
      logic [15:0] now;
      flow = rtp_ssrc(frames[i]);
      now = ip_id_offset(frames[i]);
      if (offset.exists(flow) && now != offset[flow]) begin
        if (moved[flow] && now == previous[flow]) begin
          int seen;
          seen = 0;
          for (int k = i; k < frames.size() && seen < int'(REPAIR_WINDOW) + 1; k++) begin
            if (rtp_ssrc(frames[k]) != flow) continue;
            if (seen < int'(REPAIR_WINDOW)) ctx_withhold[k] = 1'b1;
            else repaired.push_back(k);
            seen++;
          end
        end
        previous[flow] = offset[flow];
        moved[flow] = 1'b1;
      end
      if (!moved.exists(flow)) moved[flow] = 1'b0;
      offset[flow] = now;
    end
    check(repaired.size() == 1, $sformatf("%0d offset returns in the case, expected one",
                                          repaired.size()));
    foreach (repaired[r])
      $display("INFO repair: %0d packets withheld ahead of %s[%0d], which only the stride candidate can rebuild",
               REPAIR_WINDOW, frames[repaired[r]].case_name, repaired[r]);

    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(packets));
    ctx_feed_in_order();
    void'(ctx_check_loopback());

    foreach (repaired[r]) begin
      ctx_packet repair;
      ctx_packet follower;
      repair = packets[repaired[r]].peer;
      if (repair == null || !repair.delivered) begin
        fail($sformatf("%s: the repair candidate packet did not leave port 1",
                       packets[repaired[r]].name()));
        continue;
      end
      check(repair.meta.crc_outcome == CRC_REPAIR_STRIDE,
            $sformatf("%s decompressed with %s, expected CRC_REPAIR_STRIDE", repair.name(),
                      repair.meta.crc_outcome.name()));
      follower = repair.order + 1 < ctx_order.size() ? ctx_order[repair.order+1] : null;
      if (follower == null || follower.frame.port != 1 ||
          rtp_ssrc(follower.original) != rtp_ssrc(repair.original)) begin
        fail($sformatf("%s: no packet of its context right behind it on port 1", repair.name()));
        continue;
      end
      $display("INFO repair: %s passed on %s, %s admitted %0d enabled cycles later",
               repair.name(), repair.meta.crc_outcome.name(), follower.name(),
               follower.admit_cycle - repair.admit_cycle);
      check(follower.delivered && follower.meta.crc_outcome == CRC_PASS &&
            follower.same_as_original(),
            $sformatf("%s behind the repair left with %s, rebuilt %0b", follower.name(),
                      follower.meta.crc_outcome.name(), follower.same_as_original()));
    end
    read_port_counter(1, CNT_REPAIR_STRIDE, value);
    check(value == 32'(repaired.size()), $sformatf("CNT_REPAIR_STRIDE %0d, expected %0d", value,
                                                   repaired.size()));
  endtask
