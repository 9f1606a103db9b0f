  // late ACKs after a backward SN step, one voice flow with L = 3 and an ACK for every passing
  // packet in R
  localparam int unsigned ACK_WINDOW = 3;
  localparam int unsigned ACK_INTERVAL = 1;
  localparam int ACK_ROTATE_SETTLE = 12;
  localparam int ACK_CHANGE_SETTLE = 16;
  localparam int ACK_BACK_STEP = 3;
  localparam int ACK_FOLLOWING = 6;
  localparam longint ACK_PACKET_LIMIT = 20000;
  localparam int ACK_RANGE_BACK_STEP = 100;
  localparam int ACK_RANGE_BEHIND = 7;
  localparam int ACK_RANGE_FOLLOWING = 6;

  // Every element leaving m_fb_axis is held here, and the test delivers or loses each one, so
  // it decides which ACK reaches the compressor and when.
  bit          ack_link_on = 1'b0;
  fb_element_t ack_held[$];
  int          ack_lost;

  always @(posedge clk) begin : ack_link
    if (rst_n && ack_link_on && fb_out_tvalid === 1'b1 && fb_out_tready)
      ack_held.push_back(fb_element_t'(fb_out_tdata));
  end

  function automatic string ack_type_name(ctx_packet packet);
    case (packet.packet_type())
      MODES_TYPE_IR: return "IR";
      MODES_TYPE_IR_DYN: return "IR-DYN";
      MODES_TYPE_COMPRESSED: return $sformatf("compressed format %0d", packet.meta.format);
      default: return "not compressed";
    endcase
  endfunction

  // the context programme with the voice profile at L = 3, the far end in the given mode
  task automatic ack_start(string name, fb_mode_e mode, int unsigned refresh,
                           ref pmap_frame frames[$]);
    pmap_profile_t profile;
    ctx_start(name, frames);
    modes_clear();
    profile = context_profile(PROFILE_VOICE);
    profile.loss_window = 5'(ACK_WINDOW);
    profile.refresh_packets = 16'(refresh);
    write_words(REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_VOICE * PROFILE_STRIDE), PROFILE_WORDS,
                256'(pmap_profile_feedback(pmap_profile_word(profile), mode, 8'(ACK_INTERVAL))));
    commit_tables();
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    ctx_stream = 1'b1;
    ack_held.delete();
    ack_lost = 0;
    ack_link_on = 1'b1;
    tx_enable = '{1'b1, 1'b1};
  endtask

  // One packet alone through the compressor, then lost on the link or through the far end. The
  // task returns once the element it drew has left m_fb_axis.
  task automatic ack_send(pmap_frame frames[$], int index, bit lose, ref ctx_packet packets[$]);
    ctx_packet packet;
    longint start;
    packet = ctx_send(frames[index], frames[index]);
    packet.index = index;
    if (lose) ctx_withhold[index] = 1'b1;
    packets.push_back(packet);
    start = cycle;
    while (!packet.withheld && !(packet.released && packet.dropped) &&
           !(packet.peer != null && packet.peer.released &&
             (packet.peer.dropped || packet.peer.delivered)) && !finished) begin
      @(posedge clk);
      if (cycle - start > ACK_PACKET_LIMIT) begin
        fail($sformatf("%s (SN %0d) not through both ends in %0d cycles", packet.name(),
                       rtp_sequence(packet.original), ACK_PACKET_LIMIT));
        return;
      end
    end
    wait_cycles(8);
    while (fb_out_tvalid === 1'b1 && !finished) @(posedge clk);
  endtask

  function automatic bit ack_take(fb_kind_e kind, logic [15:0] sn, output fb_element_t element);
    element = '0;
    foreach (ack_held[i])
      if (ack_held[i].kind == kind && ack_held[i].sn == sn) begin
        element = ack_held[i];
        ack_held.delete(i);
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // delivered elements are applied by the block and the model before the next packet
  task automatic ack_deliver(fb_element_t element);
    fb_queue.push_back(element);
    feedback_settle();
  endtask

  task automatic ack_deliver_held();
    if (ack_held.size() == 0) return;
    foreach (ack_held[i]) fb_queue.push_back(ack_held[i]);
    ack_held.delete();
    feedback_settle();
  endtask

  function automatic void ack_lose_held();
    ack_lost += ack_held.size();
    ack_held.delete();
  endfunction

  // packets sent one at a time, each with its element looped before the next
  task automatic ack_settle_flow(pmap_frame frames[$], int count, ref ctx_packet packets[$]);
    for (int i = 0; i < count && !finished; i++) begin
      ack_send(frames, i, 1'b0, packets);
      ack_deliver_held();
    end
  endtask

  function automatic void ack_expect_type(ctx_packet packet, int expected, string role);
    check(packet.packet_type() == expected,
          $sformatf("%s %s (SN %0d) left as %s", role, packet.name(),
                    rtp_sequence(packet.original), ack_type_name(packet)));
  endfunction

  // Packets sent after the late ACK, each rebuilt to its original by the far end. The CRC drops
  // are read from the far end's own counter.
  function automatic int ack_rebuilt(string label, ctx_packet packets[$], int first, int count);
    int missed;
    missed = 0;
    for (int i = first; i < first + count && i < packets.size(); i++) begin
      if (ctx_reconstructed(packets[i])) continue;
      missed++;
      $display("MISS %s: SN %0d sent as %s, %s", label, rtp_sequence(packets[i].original),
               ack_type_name(packets[i]), modes_miss(packets[i]));
    end
    check(missed == 0, $sformatf("%s: %0d of %0d packets not rebuilt", label, missed, count));
    $display("INFO %s: %0d of %0d packets rebuilt", label, count - missed, count);
    return missed;
  endfunction

  task automatic ack_finish(ctx_packet packets[$], logic [31:0] crc_before, string label);
    logic [31:0] crc_after;
    logic [31:0] value;
    drain(200000);
    ack_lose_held();
    read_port_counter(1, CNT_DROP_CRC, crc_after);
    check(crc_after == crc_before,
          $sformatf("%s: %0d packets dropped with REASON_DROP_CRC after the late ACK", label,
                    crc_after - crc_before));
    void'(ctx_check_compressed(packets));
    void'(modes_wrong_headers());
    feedback_scoreboard();
    read_global_counter(GCNT_MODE_CHANGES, value);
    check(value == 32'd1, $sformatf("%s: GCNT_MODE_CHANGES %0d, the flow changes its mode once",
                                    label, value));
    $display("INFO %s: %0d elements lost on the link", label, ack_lost);
    ack_link_on = 1'b0;
  endtask

  // R: packets z and A delivered, the ACK for z applied after A was sent, then a - 6 to a - 4
  // lost and the ACK for A applied. That ACK confirms, and the range must still hold A, which
  // the far end holds as its reference.
  task automatic test_modes_ack_rotate_r();
    pmap_frame frames[$];
    ctx_packet packets[$];
    fb_element_t ack_z;
    fb_element_t ack_a;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    logic [31:0] crc_before;
    int z;
    int a;
    int first;
    bit found;
    z = ACK_ROTATE_SETTLE;
    a = z + 1;
    first = a + 1 + ACK_BACK_STEP;
    ack_start("modes_ack_rotate", FB_MODE_R, 0, frames);
    if (frames.size() != first + ACK_FOLLOWING ||
        rtp_sequence(frames[a + 1]) != rtp_sequence(frames[a]) - 16'd6) begin
      fail($sformatf("modes_ack_rotate holds %0d frames, not the late-ACK rotation case",
                     frames.size()));
      return;
    end

    ack_settle_flow(frames, z, packets);
    ack_send(frames, z, 1'b0, packets);
    ack_send(frames, a, 1'b0, packets);
    found = ack_take(FB_ACK, rtp_sequence(frames[z]), ack_z);
    check(found, "packet z drew no ACK");
    if (!found) return;
    found = ack_take(FB_ACK, rtp_sequence(frames[a]), ack_a);
    check(found, "packet A drew no ACK");
    if (!found) return;
    ack_lose_held();
    ack_deliver(ack_z);

    for (int i = a + 1; i < first; i++) ack_send(frames, i, 1'b1, packets);
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_before);
    ack_deliver(ack_a);
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_after);
    check(stale_after == stale_before,
          $sformatf("the late ACK for A (SN %0d) was counted stale, it confirms",
                    rtp_sequence(frames[a])));

    read_port_counter(1, CNT_DROP_CRC, crc_before);
    for (int i = first; i < first + ACK_FOLLOWING; i++) ack_send(frames, i, 1'b0, packets);
    for (int i = z; i < first; i++)
      ack_expect_type(packets[i], MODES_TYPE_COMPRESSED, "full R context sent");
    void'(ack_rebuilt("rotation by a late ACK", packets, first, ACK_FOLLOWING));
    ack_finish(packets, crc_before, "rotation by a late ACK");
  endtask

  // Packet A delivered with its ACK held, then a TOS change in a - 8 to a - 6, and the ACK for A
  // applied after the change went out. A was sent before the change, so its ACK must not confirm
  // the change. In O a compressed packet draws no ACK, so A is the flow's count refresh there,
  // and the ACK comes after the first IR-DYN, because in O the context is full again by count
  // after the L-th.
  task automatic modes_ack_change(fb_mode_e mode);
    pmap_frame frames[$];
    ctx_packet packets[$];
    fb_element_t ack_a;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    logic [31:0] crc_before;
    string label;
    int a;
    int change;
    int first;
    int late_after;
    bit found;
    label = $sformatf("%s change after a backward step", mode_name(mode));
    a = ACK_CHANGE_SETTLE;
    change = a + 1;
    first = change + ACK_BACK_STEP;
    late_after = mode == FB_MODE_O ? change : first - 1;
    ack_start("modes_ack_change", mode, mode == FB_MODE_O ? ACK_CHANGE_SETTLE : 0, frames);
    if (frames.size() != first + ACK_FOLLOWING ||
        rtp_sequence(frames[change]) != rtp_sequence(frames[a]) - 16'd8 ||
        frames[change].data[1] == frames[a].data[1]) begin
      fail($sformatf("modes_ack_change holds %0d frames, not the late-ACK change case",
                     frames.size()));
      return;
    end

    ack_settle_flow(frames, a, packets);
    ack_send(frames, a, 1'b0, packets);
    found = ack_take(FB_ACK, rtp_sequence(frames[a]), ack_a);
    check(found, "packet A drew no ACK");
    if (!found) return;
    ack_lose_held();
    ack_expect_type(packets[a], mode == FB_MODE_O ? MODES_TYPE_IR : MODES_TYPE_COMPRESSED,
                    "packet A");

    // in R every packet of the change is lost, in O only the first
    for (int i = change; i <= late_after; i++) ack_send(frames, i, 1'b1, packets);
    ack_expect_type(packets[change], MODES_TYPE_IR_DYN, "the first changed packet");
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_before);
    ack_deliver(ack_a);
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_after);
    check(stale_after == stale_before + 32'd1,
          $sformatf("the late ACK for A (SN %0d) added %0d to GCNT_FB_IGNORE_STALE, expected 1",
                    rtp_sequence(frames[a]), stale_after - stale_before));

    // nothing drawn after the late ACK comes back
    read_port_counter(1, CNT_DROP_CRC, crc_before);
    for (int i = late_after + 1; i < first + ACK_FOLLOWING; i++) begin
      ack_send(frames, i, mode == FB_MODE_R && i < first, packets);
      ack_lose_held();
    end
    if (late_after + 1 < first)
      void'(ack_rebuilt({label, ", repeats of the change"}, packets, late_after + 1,
                        first - late_after - 1));
    void'(ack_rebuilt(label, packets, first, ACK_FOLLOWING));
    ack_finish(packets, crc_before, label);
  endtask

  task automatic test_modes_ack_change_r();
    modes_ack_change(FB_MODE_R);
  endtask

  task automatic test_modes_ack_change_o();
    modes_ack_change(FB_MODE_O);
  endtask

  // O: packet Y (SN a) delivered with its ACK held, then a - 100 to a - 94, so Y's block has
  // rotated out of the range before a TOS change from a - 93 on. The first two packets of the
  // change (a - 93 and a + 1) are lost, then the ACK for Y is applied. Y was sent before the
  // change, so its ACK must not confirm it, and a + 2 must leave as the third IR-DYN. Y is the
  // flow's count refresh, because in O only an IR or IR-DYN draws an ACK.
  task automatic test_modes_ack_range_o();
    pmap_frame frames[$];
    ctx_packet packets[$];
    fb_element_t ack_y;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    logic [31:0] crc_before;
    string label;
    int y;
    int behind;
    int change;
    int first;
    bit found;
    label = "O change after Y left the range";
    y = ACK_CHANGE_SETTLE;
    behind = y + 1;
    change = behind + ACK_RANGE_BEHIND;
    first = change + 2;
    ack_start("modes_ack_range", FB_MODE_O, ACK_CHANGE_SETTLE, frames);
    if (frames.size() != first + ACK_RANGE_FOLLOWING ||
        rtp_sequence(frames[behind]) != rtp_sequence(frames[y]) - 16'(ACK_RANGE_BACK_STEP) ||
        rtp_sequence(frames[change]) != rtp_sequence(frames[change - 1]) + 16'd1 ||
        rtp_sequence(frames[change + 1]) != rtp_sequence(frames[y]) + 16'd1 ||
        frames[change - 1].data[1] != frames[y].data[1] ||
        frames[change].data[1] == frames[y].data[1]) begin
      fail($sformatf("modes_ack_range holds %0d frames, not the late-ACK range case",
                     frames.size()));
      return;
    end

    ack_settle_flow(frames, y, packets);
    ack_send(frames, y, 1'b0, packets);
    ack_expect_type(packets[y], MODES_TYPE_IR, "packet Y");
    found = ack_take(FB_ACK, rtp_sequence(frames[y]), ack_y);
    check(found, "packet Y drew no ACK");
    if (!found) return;
    ack_lose_held();

    // behind Y, then the first two packets of the change lost
    for (int i = behind; i < change; i++) begin
      ack_send(frames, i, 1'b0, packets);
      ack_lose_held();
    end
    for (int i = change; i < first; i++) begin
      ack_send(frames, i, 1'b1, packets);
      ack_expect_type(packets[i], MODES_TYPE_IR_DYN, "a lost packet of the change");
    end
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_before);
    ack_deliver(ack_y);
    read_global_counter(GCNT_FB_IGNORE_STALE, stale_after);
    check(stale_after == stale_before + 32'd1,
          $sformatf("the late ACK for Y (SN %0d) added %0d to GCNT_FB_IGNORE_STALE, expected 1",
                    rtp_sequence(frames[y]), stale_after - stale_before));

    // nothing drawn after the late ACK comes back
    read_port_counter(1, CNT_DROP_CRC, crc_before);
    for (int i = first; i < first + ACK_RANGE_FOLLOWING; i++) begin
      ack_send(frames, i, 1'b0, packets);
      ack_lose_held();
    end
    ack_expect_type(packets[first], MODES_TYPE_IR_DYN, "the third packet of the change");
    void'(ack_rebuilt({label, ", packets behind Y"}, packets, behind, ACK_RANGE_BEHIND));
    void'(ack_rebuilt(label, packets, first, ACK_RANGE_FOLLOWING));
    ack_finish(packets, crc_before, label);
  endtask
