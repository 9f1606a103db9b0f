  // a voice format that reaches three SNs back
  localparam int unsigned WINDOW_FORMAT_BACK = 10;
  localparam int unsigned WINDOW_BACK_OFFSET = 3;
  localparam int unsigned WINDOW_LEARN_L = 10;
  localparam int unsigned WINDOW_LOWERED_L = 3;
  localparam int unsigned WINDOW_LEARN_COUNT = 8;
  localparam int unsigned WINDOW_COUNT_RANGE = 32;
  localparam int unsigned WINDOW_ACK_INTERVAL = 255;
  localparam int unsigned WINDOW_JUMP = 4000;
  localparam int unsigned WINDOW_AFTER_LOSS = 6;

  // compressor state word 0
  localparam int unsigned WINDOW_STATE_BITS = 0;
  localparam int unsigned WINDOW_MODE_BITS = 2;
  localparam int unsigned WINDOW_COUNT_BITS = 14;
  localparam int unsigned WINDOW_STATE_FULL = 2;

  function automatic pmap_format_t window_format(int unsigned index);
    pmap_format_t format;
    format = context_format(index);
    if (index == WINDOW_FORMAT_BACK) begin
      format.p_sn = 8'(WINDOW_BACK_OFFSET);
      format.p_ts = 8'(WINDOW_BACK_OFFSET);
    end
    return format;
  endfunction

  function automatic pmap_profile_t window_profile(int unsigned loss_window);
    pmap_profile_t profile;
    profile = context_profile(PROFILE_VOICE);
    profile.loss_window = 5'(loss_window);
    profile.format_mask[WINDOW_FORMAT_BACK] = 1'b1;
    return profile;
  endfunction

  // The voice profile compresses on carrier 20 and decompresses on carrier 21, so one write sets
  // the loss window of both ends and the mode of the far end.
  task automatic window_commit(int unsigned loss_window, fb_mode_e mode);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_VOICE * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_feedback(pmap_profile_word(window_profile(loss_window)), mode,
                                           8'(WINDOW_ACK_INTERVAL))));
    commit_tables();
  endtask

  task automatic window_start(int unsigned loss_window, fb_mode_e mode, ref pmap_frame first[$]);
    ctx_start("reuse_first", first);
    modes_clear();
    write_words(REG_FORMAT_BASE + AXIL_ADDR_W'(WINDOW_FORMAT_BACK * FORMAT_STRIDE), FORMAT_WORDS,
                256'(pmap_format_word(window_format(WINDOW_FORMAT_BACK))));
    window_commit(loss_window, mode);
    modes_channel(8, 64, 0);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 10, 3, 100, 0);
    ctx_stream = 1'b1;
  endtask

  // traffic and the feedback channel both idle, every element placed
  task automatic window_quiet();
    longint start;
    drain(400000);
    start = cycle;
    while ((modes_hops.size() != 0 || fb_out_tvalid === 1'b1) && !finished) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail("feedback channel did not drain");
        break;
      end
    end
    feedback_settle();
    drain(400000);
  endtask

  task automatic window_send(pmap_frame frames[$], ref ctx_packet packets[$]);
    ctx_queue(frames, packets);
    tx_enable = '{1'b1, 1'b1};
    window_quiet();
  endtask

  // word 0 of the compressor state, read out through the control port
  task automatic window_state(int unsigned id, output logic [31:0] word);
    pmap_model_fields_pkg::key_word_t key;
    context_readout(id, key);
    axil_read(REG_CTX_STATE_BASE, word);
  endtask

  function automatic int unsigned window_count(logic [31:0] word);
    return int'(word[WINDOW_COUNT_BITS+:5]);
  endfunction

  function automatic logic [15:0] window_sn_bits(byte unsigned header[$], int unsigned width);
    logic [15:0] value;
    value = '0;
    for (int i = 0; i < int'(width); i++) value = {value[14:0], header[3+i/8][7-i%8]};
    return value;
  endfunction

  // the SN that a decompressor holding the reference rebuilds, inside [reference - p,
  // reference - p + 2^k - 1]
  function automatic logic [15:0] window_decode(logic [15:0] bits, int unsigned width,
                                                int offset, logic [15:0] reference);
    logic [15:0] base;
    logic [15:0] mask;
    if (width >= 16) return bits;
    base = 16'(reference - 16'(offset));
    mask = 16'((1 << width) - 1);
    return 16'(base + ((bits - base) & mask));
  endfunction

  // The SN a packet carries, decoded from its egress header against each reference. An IR or
  // IR-DYN carries the whole SN. Every miss is printed.
  function automatic int window_cover(ctx_packet packet, logic [15:0] sn,
                                      logic [15:0] references[$]);
    pmap_format_t format;
    logic [15:0] bits;
    int misses;
    int offset;
    if (!packet.delivered || packet.out.size() < 10) begin
      $display("MISS %s: the packet with SN %04h did not leave its port", packet.name(), sn);
      return references.size();
    end
    misses = 0;
    case (packet.packet_type())
      MODES_TYPE_IR, MODES_TYPE_IR_DYN: begin
        bits = packet.packet_type() == MODES_TYPE_IR ? {packet.out[4], packet.out[5]} :
            {packet.out[8], packet.out[9]};
        if (bits != sn) begin
          $display("MISS %s: type %0d carries SN %04h, sent %04h", packet.name(),
                   packet.packet_type(), bits, sn);
          misses = references.size();
        end
      end
      MODES_TYPE_COMPRESSED: begin
        format = window_format(int'(packet.out[2][3:0]));
        offset = int'($signed(format.p_sn));
        bits = window_sn_bits(packet.out, int'(format.k_sn));
        foreach (references[r]) begin
          logic [15:0] rebuilt;
          rebuilt = window_decode(bits, int'(format.k_sn), offset, references[r]);
          if (rebuilt == sn) continue;
          misses++;
          $display("MISS %s: format %0d (k_sn %0d, p %0d) decodes to SN %04h against reference %04h, sent %04h",
                   packet.name(), packet.out[2][3:0], format.k_sn, offset, rebuilt,
                   references[r], sn);
        end
      end
      default: begin
        $display("MISS %s: no compressed header on egress", packet.name());
        misses = references.size();
      end
    endcase
    return misses;
  endfunction

  // U only, with a commit that lowers L under a live context. The flow learns with L = 10 and
  // runs until its block count reads 8, then L becomes 3. The count must close at once, so the
  // packet that repeats SN s - 1 right after SN s has to be sent in a format whose interval
  // holds s - 1 against each of the last three packets. The commit is followed by 32 - 8
  // packets, so a five-bit count running on past L would wrap exactly at s.
  task automatic test_modes_window_commit();
    pmap_frame first[$];
    pmap_frame frames[$];
    ctx_packet packets[$];
    ctx_packet after[$];
    logic [15:0] references[$];
    logic [31:0] value[GLOBAL_COUNTERS];
    logic [31:0] word;
    perf_flow builder;
    int unsigned id;
    int unsigned before_commit;
    int misses;
    int last;

    window_start(WINDOW_LEARN_L, FB_MODE_U, first);

    // learning, then up to a block count of 8
    frames = first;
    builder = modes_voice_flow(first[first.size()-1]);
    perf_advance(builder);
    before_commit = first.size() + (WINDOW_LEARN_COUNT + WINDOW_LEARN_L -
                                    first.size() % WINDOW_LEARN_L) % WINDOW_LEARN_L;
    while (frames.size() < int'(before_commit)) frames.push_back(modes_next(builder, rng.below(3)));
    window_send(frames, packets);
    id = int'(packets[0].meta.ctx_id);
    window_state(id, word);
    check(window_count(word) == WINDOW_LEARN_COUNT,
          $sformatf("block count %0d after %0d packets with L %0d, expected %0d",
                    window_count(word), before_commit, WINDOW_LEARN_L, WINDOW_LEARN_COUNT));

    // L lowered under the live context, then on to s and back to s - 1
    window_commit(WINDOW_LOWERED_L, FB_MODE_U);
    frames.delete();
    for (int i = 0; i < int'(WINDOW_COUNT_RANGE - WINDOW_LEARN_COUNT); i++)
      frames.push_back(modes_next(builder, rng.below(3)));
    last = frames.size() - 1;
    frames.push_back(clone_frame(frames[last-1], frames[last-1].port, frames[last-1].carrier, 1));
    window_send(frames, after);

    for (int i = last - int'(WINDOW_LOWERED_L) + 1; i <= last; i++)
      references.push_back(rtp_sequence(after[i].original));
    misses = window_cover(after[last+1], rtp_sequence(after[last+1].original), references);
    $display("INFO window commit: SN %04h after %04h left as type %0d format %0d, %0d of %0d references miss it",
             rtp_sequence(after[last+1].original), rtp_sequence(after[last].original),
             after[last+1].packet_type(), after[last+1].meta.format, misses, references.size());
    check(misses == 0, $sformatf("the repeated SN %04h leaves the interval of %0d of the last %0d packets",
                                 rtp_sequence(after[last+1].original), misses, WINDOW_LOWERED_L));
    if (!ctx_reconstructed(after[last+1])) $display("MISS %s: %s", after[last+1].name(),
                                                     modes_miss(after[last+1]));
    check(ctx_reconstructed(after[last+1]), "the repeated SN was not rebuilt at the far end");
    void'(modes_wrong_headers());
    modes_settle(value);
  endtask

  // R and back to U. The far end in R acknowledges every IR and IR-DYN, and no compressed
  // packet with an ACK interval of 255. L + 2 compressed packets then leave the block count at
  // L. An ACK with mode U, after a commit that sets the far end to U, moves the flow back. Of
  // the 29 - L packets that follow, two jump by 4000, one steps back to 1 past the last and is
  // lost, and the six after it must all be rebuilt. The lengths are chosen so that a five-bit
  // count running on from L would wrap at the lost packet.
  task automatic test_modes_window_r_back();
    pmap_frame first[$];
    pmap_frame frames[$];
    ctx_packet learned[$];
    ctx_packet confirmed[$];
    ctx_packet held[$];
    ctx_packet tail[$];
    logic [31:0] value[GLOBAL_COUNTERS];
    logic [31:0] word;
    logic [31:0] crc_drops_before;
    logic [31:0] crc_drops_after;
    perf_flow builder;
    fb_element_t element;
    int unsigned loss_window;
    int unsigned id;
    int unsigned steady;
    int lost;
    int rebuilt;

    loss_window = 3 + (seed - 1) % 4;
    window_start(loss_window, FB_MODE_R, first);

    // Learning in U, answered with ACKs of mode R. The case leaves before the first of them
    // arrives, so one more packet goes out in R and its ACK confirms.
    window_send(first, learned);
    id = int'(learned[0].meta.ctx_id);
    builder = modes_voice_flow(first[first.size()-1]);
    perf_advance(builder);
    frames.delete();
    frames.push_back(modes_next(builder, 0));
    window_send(frames, confirmed);
    window_state(id, word);
    check(word[WINDOW_MODE_BITS+:2] == 2'(FB_MODE_R) &&
          word[WINDOW_STATE_BITS+:2] == 2'(WINDOW_STATE_FULL),
          $sformatf("compressor state word 0 %08h after learning, expected mode R and full", word));

    // L + 2 compressed packets without an ACK
    frames.delete();
    for (int i = 0; i < int'(loss_window) + 2; i++) frames.push_back(modes_next(builder, rng.below(3)));
    window_send(frames, held);
    window_state(id, word);
    check(window_count(word) == loss_window,
          $sformatf("block count %0d in R after %0d packets without an ACK, expected L %0d",
                    window_count(word), loss_window + 2, loss_window));

    // far end to U, then its ACK with mode U
    window_commit(loss_window, FB_MODE_U);
    element = fb_element(id, FB_ACK, FB_MODE_U);
    element.reserved = '0;
    element.carrier = CARRIER_W'(CARRIER_DECOMPRESS);
    element.incarnation = FB_INCARNATION_W'(modes_last_tag(int'(id)));
    element.sn = rtp_sequence(frames[frames.size()-1]);
    fb_queue.push_back(element);
    window_quiet();
    window_state(id, word);
    check(word[WINDOW_MODE_BITS+:2] == 2'(FB_MODE_U) && window_count(word) == loss_window,
          $sformatf("compressor state word 0 %08h after the ACK with mode U, expected mode U and block count %0d",
                    word, loss_window));

    // 29 - L packets, the jump, the lost step back and the six after it
    frames.delete();
    steady = 29 - loss_window;
    for (int i = 0; i < int'(steady); i++) frames.push_back(modes_next(builder, rng.below(3)));
    builder.sequence_number += 16'(WINDOW_JUMP - 1);
    builder.ip_id += 16'(WINDOW_JUMP - 1);
    builder.timestamp += 32'(WINDOW_JUMP - 1) * 32'(VOICE_STRIDE);
    for (int i = 0; i < 2; i++) frames.push_back(modes_next(builder, rng.below(3)));
    builder.sequence_number -= 16'(WINDOW_JUMP + 1);
    builder.ip_id -= 16'(WINDOW_JUMP + 1);
    builder.timestamp -= 32'(WINDOW_JUMP + 1) * 32'(VOICE_STRIDE);
    for (int i = 0; i < int'(WINDOW_AFTER_LOSS) + 1; i++)
      frames.push_back(modes_next(builder, rng.below(3)));
    lost = int'(steady) + 2;
    ctx_withhold[lost] = 1'b1;
    read_port_counter(1, CNT_DROP_CRC, crc_drops_before);
    window_send(frames, tail);
    read_port_counter(1, CNT_DROP_CRC, crc_drops_after);

    rebuilt = 0;
    for (int i = lost + 1; i <= lost + int'(WINDOW_AFTER_LOSS); i++) begin
      if (ctx_reconstructed(tail[i])) begin
        rebuilt++;
        continue;
      end
      $display("MISS %s SN %04h after the lost SN %04h: %s", tail[i].name(),
               rtp_sequence(tail[i].original), rtp_sequence(tail[lost].original),
               modes_miss(tail[i]));
    end
    $display("INFO window R back with L %0d: %0d of %0d packets after the lost one rebuilt, %0d CRC drops on port 1",
             loss_window, rebuilt, WINDOW_AFTER_LOSS, crc_drops_after - crc_drops_before);
    check(tail[lost].withheld, "the packet that steps back was not lost on the link");
    check(rebuilt == int'(WINDOW_AFTER_LOSS),
          $sformatf("%0d of the %0d packets after one lost packet within the window rebuilt",
                    rebuilt, WINDOW_AFTER_LOSS));
    check(crc_drops_after == crc_drops_before,
          $sformatf("%0d packets dropped with REASON_DROP_CRC on port 1 after one lost packet",
                    crc_drops_after - crc_drops_before));
    void'(modes_wrong_headers());
    modes_settle(value);
  endtask
