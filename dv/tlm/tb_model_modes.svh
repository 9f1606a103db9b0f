  // bidirectional modes, worked by hand from the tables of the specification

  localparam int PROFILE_UDP = 2;
  localparam int MODES_LOSS_WINDOW = 4;

  function automatic void commit_tables();
    model.commit_request();
    model.commit_flip();
    model.commit_done();
  endfunction

  function automatic void profile_word(int profile, int word, logic [31:0] value);
    void'(model.write_register(REG_PROFILE_BASE + AXIL_ADDR_W'(profile * PROFILE_STRIDE + 4 * word),
                               value));
    commit_tables();
  endfunction

  // decompressor mode and ACK interval of the decompression profile
  function automatic void decompressor_mode(int mode, int interval);
    profile_word(PROFILE_DECOMPRESS, 2, 32'(mode) | (32'(interval) << 8));
  endfunction

  // The UDP flow of model_flows, whose IP ID and master SN both move by one. Every fifth frame
  // has no UDP checksum there, so it is given one to keep the flag, and with it the state,
  // unchanged.
  function automatic void udp_flow(ref pmap_frame flow[$]);
    pmap_frame frames[$];
    flow.delete();
    void'(read_case(case_folder, "model_flows", frames));
    foreach (frames[i])
      if (frames[i].data[0] == 8'h45 && frames[i].data[9] == 8'd17 &&
          {frames[i].data[22], frames[i].data[23]} == 16'd9000) begin
        if ({frames[i].data[26], frames[i].data[27]} == 16'h0) frames[i].data[27] = 8'h01;
        flow.push_back(frames[i]);
      end
  endfunction

  function automatic fb_element_t element_of(ctx_id_t id, fb_kind_e kind, fb_mode_e mode,
                                             bit [3:0] incarnation, bit [15:0] sn,
                                             int carrier = 0);
    fb_element_t element;
    element = '0;
    element.cid = id;
    element.kind = kind;
    element.mode = mode;
    element.incarnation = incarnation;
    element.sn = sn;
    element.carrier = CARRIER_W'(carrier);
    return element;
  endfunction

  function automatic string state_text(compressor_state_t s);
    return $sformatf(
        "state %0d mode %0d update %0d offset %0d blocks %0d sn %0d-%0d / %0d-%0d sent %0d pending %0d unack %0d tag %0d",
        s.state, s.mode, s.update_repeat, s.offset_repeat, s.block_count, s.sn_low_previous,
        s.sn_high_previous, s.sn_low, s.sn_high, s.highest_sent, s.pending_sn, s.unacknowledged,
        s.incarnation);
  endfunction

  function automatic string element_text(bit valid, fb_element_t element);
    if (!valid) return "no element";
    return $sformatf("%s cid %0h tag %0d mode %s sn %0d carrier %0d", element.kind.name(),
                     element.cid, element.incarnation, element.mode.name(), element.sn,
                     element.carrier);
  endfunction

  function automatic void check_element(string name, pmap_expect outcome, bit valid,
                                        fb_element_t expected);
    check(outcome.feedback_valid == valid && (!valid || outcome.feedback == expected),
          $sformatf("%s: %s, expected %s", name,
                    element_text(outcome.feedback_valid, outcome.feedback),
                    element_text(valid, expected)));
  endfunction

  // counts, the element at the head of a previous state word and the readout of the tag
  function automatic void tag_rules();
    pmap_frame flow[$];
    pmap_frame carried;
    pmap_expect outcome;
    pmap_expect restored;
    key_word_t key;
    state_word_t word;
    byte unsigned image[$];
    byte unsigned plain[$];
    fields_t f;
    int location[WAYS];
    int index;
    int failures;
    int reports;

    // tag sequence and failure count
    check(next_incarnation(4'd0) == 4'd1 && next_incarnation(4'd1) == 4'd2 &&
          next_incarnation(4'd14) == 4'd15 && next_incarnation(4'd15) == 4'd1,
          "tag sequence 0, 1, 14, 15 does not give 1, 2, 15, 1");
    failures = 0;
    reports = 0;
    for (int i = 1; i <= 272; i++) begin
      failures = failure_step(failures);
      if (failure_reported(failures)) reports++;
      if (i == 255) check(failures == 255, $sformatf("failure count %0d after 255 failures", failures));
      if (i == 256) check(failures == 240, $sformatf("failure count %0d after 256 failures", failures));
      if (i == 271) check(failures == 255, $sformatf("failure count %0d after 271 failures", failures));
    end
    check(failures == 240 && reports == 21,
          $sformatf("272 failures end at %0d with %0d elements, expected 240 and 21", failures,
                    reports));
    check(failure_reported(1) && failure_reported(2) && !failure_reported(3) &&
          failure_reported(4) && !failure_reported(6) && failure_reported(8) &&
          !failure_reported(12) && failure_reported(16) && !failure_reported(24) &&
          failure_reported(48) && !failure_reported(255), "failure counts that draw an element");

    // the byte of mode and tag in the CRC image, ahead of the checksum and the dynamic tail
    f.kind = KIND_UDP;
    f.ipv6 = 1'b0;
    f.ip_length = 16'h0102;
    f.mode = 2'(MODE_R);
    f.incarnation = 4'd9;
    crc_image(plain, f, 1'b1, 1'b1);
    crc_image(image, f, 1'b1, 1'b1, 1'b1);
    check(image.size() == plain.size() + 1 && image[image.size()-13] == 8'h29 &&
          image[image.size()-15] == 8'h01 && image[image.size()-14] == 8'h02,
          "mode and tag byte not between the IP length and the UDP checksum");

    // power-up words of 15, 7 and 0 tags, and a decompressor word
    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    udp_flow(flow);
    check(flow.size() >= 12, "model_flows holds too few UDP frames");
    if (flow.size() < 12) return;
    check(model.key_of_frame(flow[0], model.bank_active, key), "UDP flow has no compression key");
    model.locations_of(key, location);
    index = location[0];
    word = '1;
    word[336+:4] = 4'd15;
    model.power_up_state(index, word);
    outcome = model.predict(flow[0], model.bank_active);
    check(outcome.learned && int'(outcome.meta.ctx_id) == index &&
          outcome.data[2][7:4] == 4'b1000 && outcome.data[3] == 8'h41,
          $sformatf("learn over a tag of 15: IR bytes 2 and 3 are %02h %02h, expected 8x 41",
                    outcome.data[2], outcome.data[3]));
    carried = carry(outcome.data, "tag", 0);
    restored = model.predict(carried, model.bank_active);
    check(restored.meta.mode == MODE_DECOMPRESS && restored.data == flow[0].data &&
          model.decompressor_of(restored.meta.ctx_id).incarnation_seen == 4'd1 &&
          model.decompressor_of(restored.meta.ctx_id).mode_seen == 2'(MODE_U),
          {"IR with tag 1 at the far end: ", restored.describe()});

    // the tag byte lies inside the IR's CRC
    carried.data[3] ^= 8'h06;
    restored = model.predict(carried, model.bank_active);
    check(restored.drop && restored.meta.reason == REASON_DROP_CRC,
          {"IR with a changed tag: ", restored.describe()});

    // delete then learn again over the live tag
    check(model.control_delete(key), "delete of the UDP flow found nothing");
    outcome = model.predict(flow[1], model.bank_active);
    check(outcome.learned && int'(outcome.meta.ctx_id) == index && outcome.data[3] == 8'h42,
          $sformatf("learn after a delete: IR byte 3 %02h, expected 42", outcome.data[3]));
    void'(model.control_delete(key));
    word = '0;
    word[336+:4] = 4'd7;
    model.power_up_state(index, word);
    outcome = model.predict(flow[2], model.bank_active);
    check(outcome.data[3] == 8'h48, $sformatf("learn over a tag of 7: IR byte 3 %02h", outcome.data[3]));

    // a decompressor word carries no tag, so the next one is 1
    void'(model.control_delete(key));
    word = '0;
    word[1:0] = 2'(CONTEXT_FULL);
    word[32+:32] = 32'h1234_5678;
    model.power_up_state(index, word);
    outcome = model.predict(flow[3], model.bank_active);
    check(outcome.data[3] == 8'h41, $sformatf("learn over a decompressor word: IR byte 3 %02h",
                                               outcome.data[3]));

    // An insert takes the next tag, and the packet that starts from the state it left takes the
    // one after.
    void'(model.control_delete(key));
    word = '0;
    word[336+:4] = 4'd3;
    model.power_up_state(index, word);
    check(model.control_insert(key, model.bank_active) &&
          int'(model.operation_result[30:16]) == index, "insert did not take the location");
    check(model.state_table[index] == (state_word_t'(4'd4) << 336),
          $sformatf("state after an insert over tag 3 is %h", model.state_table[index]));
    outcome = model.predict(flow[4], model.bank_active);
    check(!outcome.learned && outcome.data[3] == 8'h45 && {outcome.data[4], outcome.data[5]} == 0,
          $sformatf("first packet after the insert: IR bytes 3 to 5 %02h %02h %02h",
                    outcome.data[3], outcome.data[4], outcome.data[5]));
  endfunction

  // a full context of loss window 4 with the ranges 100 to 103 and 104 to 105, and 105 sent last
  function automatic compressor_state_t worked_state(int mode);
    compressor_state_t s;
    s = unpack_compressor('0);
    s.state = CONTEXT_FULL;
    s.mode = mode;
    s.offset_repeat = 3;
    s.block_count = 2;
    s.sn_low_previous = 16'd100;
    s.sn_high_previous = 16'd103;
    s.sn_low = 16'd104;
    s.sn_high = 16'd105;
    s.highest_sent = 16'd105;
    s.pending_sn = 16'd100;
    s.incarnation = 4'd5;
    s.unacknowledged = 6;
    return s;
  endfunction

  function automatic void element_case(string name, compressor_state_t previous,
                                       fb_element_t element, compressor_state_t expected,
                                       int stale = 0, int changes = 0);
    compressor_state_t after;
    int stale_before;
    int changes_before;
    stale_before = int'(model.global_counter[GCNT_FB_IGNORE_STALE]);
    changes_before = int'(model.global_counter[GCNT_MODE_CHANGES]);
    after = model.feedback_step(previous, element, MODES_LOSS_WINDOW);
    stale_before = int'(model.global_counter[GCNT_FB_IGNORE_STALE]) - stale_before;
    changes_before = int'(model.global_counter[GCNT_MODE_CHANGES]) - changes_before;
    check(state_text(after) == state_text(expected) && stale_before == stale &&
          changes_before == changes,
          $sformatf("%s:\n  %s, stale %0d, mode changes %0d\nexpected\n  %s, stale %0d, mode changes %0d",
                    name, state_text(after), stale_before, changes_before, state_text(expected),
                    stale, changes));
  endfunction

  // every event of the compressor table in each mode, on one worked state
  function automatic void compressor_events();
    compressor_state_t given;
    compressor_state_t want;
    model = new();

    // U acts only on a mode request
    given = worked_state(MODE_U);
    element_case("U confirming ACK", given, element_of(0, FB_ACK, FB_MODE_U, 5, 104), given);
    element_case("U NACK", given, element_of(0, FB_NACK, FB_MODE_U, 5, 0), given);
    element_case("U STATIC-NACK", given, element_of(0, FB_STATIC_NACK, FB_MODE_U, 5, 0), given);
    element_case("U ACK of another tag", given, element_of(0, FB_ACK, FB_MODE_O, 6, 104), given, 1);
    element_case("U STATIC-NACK of tag 0 asking for O", given,
                 element_of(0, FB_STATIC_NACK, FB_MODE_O, 0, 0), given);
    want = given;
    want.mode = MODE_O;
    want.state = CONTEXT_STATIC;
    want.update_repeat = 4;
    want.pending_sn = 16'd106;
    want.unacknowledged = 0;
    element_case("U NACK asking for O", given, element_of(0, FB_NACK, FB_MODE_O, 5, 0), want, 0, 1);
    want.mode = MODE_R;
    element_case("U ACK asking for R", given, element_of(0, FB_ACK, FB_MODE_R, 5, 104), want, 0, 1);

    // O
    given = worked_state(MODE_O);
    given.state = CONTEXT_STATIC;
    given.update_repeat = 3;
    want = given;
    want.state = CONTEXT_FULL;
    want.update_repeat = 0;
    want.pending_sn = 16'd104;
    want.unacknowledged = 0;
    element_case("O confirming ACK", given, element_of(0, FB_ACK, FB_MODE_O, 5, 104), want);
    want.pending_sn = 16'd100;
    element_case("O ACK at the pending SN", given, element_of(0, FB_ACK, FB_MODE_O, 5, 100), want);
    want.pending_sn = 16'd105;
    element_case("O ACK at the highest SN", given, element_of(0, FB_ACK, FB_MODE_O, 5, 105), want);
    element_case("O ACK before the pending SN", given, element_of(0, FB_ACK, FB_MODE_O, 5, 99), given, 1);
    element_case("O ACK past the highest SN", given, element_of(0, FB_ACK, FB_MODE_O, 5, 106), given, 1);
    element_case("O ACK of tag 0", given, element_of(0, FB_ACK, FB_MODE_O, 0, 104), given, 1);
    given = worked_state(MODE_O);
    want = given;
    want.state = CONTEXT_STATIC;
    want.update_repeat = 4;
    want.pending_sn = 16'd106;
    want.unacknowledged = 0;
    element_case("O NACK on full", given, element_of(0, FB_NACK, FB_MODE_O, 5, 0), want);
    given.state = CONTEXT_STATIC;
    given.update_repeat = 2;
    element_case("O NACK while IR-DYNs repeat", given, element_of(0, FB_NACK, FB_MODE_O, 5, 0), want);
    given.state = CONTEXT_NONE;
    want.state = CONTEXT_NONE;
    element_case("O NACK on none", given, element_of(0, FB_NACK, FB_MODE_O, 5, 0), want);
    given = worked_state(MODE_O);
    element_case("O STATIC-NACK", given, element_of(0, FB_STATIC_NACK, FB_MODE_O, 5, 0), want);
    element_case("O STATIC-NACK of tag 0 asking for R", given,
                 element_of(0, FB_STATIC_NACK, FB_MODE_R, 0, 0), want);

    // R
    given = worked_state(MODE_R);
    given.state = CONTEXT_STATIC;
    given.update_repeat = 4;
    want = given;
    want.state = CONTEXT_FULL;
    want.update_repeat = 0;
    want.offset_repeat = 0;
    want.pending_sn = 16'd104;
    want.unacknowledged = 0;
    want.block_count = 0;
    want.sn_low_previous = 16'd104;
    want.sn_high_previous = 16'd105;
    element_case("R ACK in the current block", given, element_of(0, FB_ACK, FB_MODE_R, 5, 104), want);
    want = given;
    want.state = CONTEXT_FULL;
    want.update_repeat = 0;
    want.offset_repeat = 0;
    want.pending_sn = 16'd102;
    want.unacknowledged = 0;
    element_case("R ACK before the current block", given, element_of(0, FB_ACK, FB_MODE_R, 5, 102), want);
    given.block_count = 0;
    given.highest_sent = 16'd103;
    want.block_count = 0;
    want.highest_sent = 16'd103;
    want.pending_sn = 16'd103;
    element_case("R ACK with no current block", given, element_of(0, FB_ACK, FB_MODE_R, 5, 103), want);
    element_case("R ACK past the previous block alone", given,
                 element_of(0, FB_ACK, FB_MODE_R, 5, 104), given, 1);
    given = worked_state(MODE_R);
    want = given;
    want.state = CONTEXT_STATIC;
    want.update_repeat = 4;
    want.pending_sn = 16'd106;
    want.unacknowledged = 0;
    element_case("R NACK", given, element_of(0, FB_NACK, FB_MODE_R, 5, 0), want);
    want.state = CONTEXT_NONE;
    element_case("R STATIC-NACK", given, element_of(0, FB_STATIC_NACK, FB_MODE_R, 5, 0), want);
    want = given;
    want.mode = MODE_U;
    want.state = CONTEXT_STATIC;
    want.update_repeat = 4;
    want.pending_sn = 16'd106;
    want.unacknowledged = 0;
    element_case("R ACK asking for U", given, element_of(0, FB_ACK, FB_MODE_U, 5, 104), want, 0, 1);

    // confirm window across the SN wrap, and none right after the pending SN moved past high
    given = worked_state(MODE_O);
    given.pending_sn = 16'hFFF0;
    given.sn_low_previous = 16'hFFF0;
    given.sn_high_previous = 16'hFFFA;
    given.sn_low = 16'hFFFB;
    given.sn_high = 16'h0005;
    given.highest_sent = 16'h0005;
    given.block_count = 3;
    want = given;
    want.update_repeat = 0;
    want.unacknowledged = 0;
    want.pending_sn = 16'hFFF0;
    element_case("O ACK at a pending SN of FFF0", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'hFFF0), want);
    want.pending_sn = 16'h0005;
    element_case("O ACK at a high SN of 5", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'h0005), want);
    element_case("O ACK at FFEF", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'hFFEF), given, 1);
    element_case("O ACK at 6", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'h0006), given, 1);
    given = model.feedback_step(given, element_of(0, FB_NACK, FB_MODE_O, 5, 0), MODES_LOSS_WINDOW);
    check(given.pending_sn == 16'h0006, $sformatf("pending SN %04h after a NACK", given.pending_sn));
    element_case("O ACK at high after a NACK", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'h0005), given, 1);
    element_case("O ACK past high after a NACK", given, element_of(0, FB_ACK, FB_MODE_O, 5, 16'h0006), given, 1);
  endfunction

  // one packet of the UDP flow, checked for its type and the compressor state it leaves
  function automatic void send_and_check(string name, pmap_frame frame, int packet_type,
                                         int state, int unacknowledged);
    pmap_expect outcome;
    compressor_state_t s;
    outcome = model.predict(frame, model.bank_active);
    s = model.compressor_of(outcome.meta.ctx_id);
    check(outcome.meta.mode == MODE_COMPRESS && int'(outcome.data[2][7:6]) == packet_type &&
          s.state == state && s.unacknowledged == unacknowledged,
          $sformatf("%s: %s, type %0d, %s; expected type %0d, state %0d, unack %0d", name,
                    outcome.note, outcome.data[2][7:6], state_text(s), packet_type, state,
                    unacknowledged));
  endfunction

  function automatic void apply(ctx_id_t id, fb_kind_e kind, fb_mode_e mode, bit [15:0] sn);
    check(model.feedback_element(element_of(id, kind, mode, 4'd1, sn), 0, 0) == FEEDBACK_APPLIED,
          "element for the UDP flow not applied");
  endfunction

  // R on the UDP flow: IR-DYN until an ACK, the static-only limit of 2L and the limit of 16,384
  function automatic void reliable_packets();
    pmap_frame flow[$];
    pmap_expect outcome;
    compressor_state_t s;
    ctx_id_t id;
    int stale;

    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    udp_flow(flow);
    if (flow.size() < 30) begin
      check(1'b0, "model_flows holds too few UDP frames");
      return;
    end

    // U start: four IRs, then full
    outcome = model.predict(flow[0], model.bank_active);
    id = outcome.meta.ctx_id;
    check(outcome.learned && outcome.data[2][7:6] == 2'(PACKET_IR), "UDP flow did not learn");
    for (int i = 1; i < 4; i++) send_and_check("U IR", flow[i], PACKET_IR, i < 3 ? CONTEXT_NONE :
                                               CONTEXT_FULL, i + 1);

    // to R, then IR-DYN without end until an ACK
    apply(id, FB_ACK, FB_MODE_R, 16'd3);
    s = model.compressor_of(id);
    check(s.mode == MODE_R && s.state == CONTEXT_STATIC && s.pending_sn == 16'd4 &&
          s.unacknowledged == 0 && model.global_counter[GCNT_MODE_CHANGES] == 1,
          {"after the mode request for R: ", state_text(s)});
    for (int i = 4; i < 7; i++) send_and_check("R IR-DYN", flow[i], PACKET_IR_DYN, CONTEXT_STATIC,
                                               i - 3);
    check(model.compressor_of(id).update_repeat == 4, "an R packet lowered the update repeat");
    apply(id, FB_ACK, FB_MODE_R, 16'd5);
    s = model.compressor_of(id);
    check(s.state == CONTEXT_FULL && s.pending_sn == 16'd5 && s.block_count == 0 &&
          s.sn_low_previous == 16'd4 && s.sn_high_previous == 16'd6,
          {"after the confirming ACK of SN 5: ", state_text(s)});
    send_and_check("R after the ACK", flow[7], PACKET_COMPRESSED, CONTEXT_FULL, 1);

    // NACK, 2L IR-DYNs, then IR
    apply(id, FB_NACK, FB_MODE_R, 16'd0);
    check(model.compressor_of(id).pending_sn == 16'd8, "pending SN after the R NACK");
    for (int i = 8; i < 16; i++)
      send_and_check("R static-only", flow[i], PACKET_IR_DYN, i < 15 ? CONTEXT_STATIC :
                     CONTEXT_NONE, i - 7);
    send_and_check("R after 2L IR-DYNs", flow[16], PACKET_IR, CONTEXT_NONE, 9);
    apply(id, FB_ACK, FB_MODE_R, 16'd16);
    s = model.compressor_of(id);
    check(s.state == CONTEXT_FULL && s.sn_low_previous == 16'd7 && s.sn_high_previous == 16'd16,
          {"after the ACK of the IR: ", state_text(s)});
    send_and_check("R after the ACK of the IR", flow[17], PACKET_COMPRESSED, CONTEXT_FULL, 1);

    // the 16,384th packet without an ACK moves the context down
    s = model.compressor_of(id);
    s.unacknowledged = 16382;
    model.write_state(int'(id), pack_compressor(s));
    send_and_check("R 16,383rd packet", flow[18], PACKET_COMPRESSED, CONTEXT_FULL, 16383);
    send_and_check("R 16,384th packet", flow[19], PACKET_COMPRESSED, CONTEXT_STATIC, 0);
    s = model.compressor_of(id);
    check(s.pending_sn == 16'd20 && s.block_count == 0 && s.sn_low == 16'd19 &&
          s.sn_high == 16'd19 && s.sn_low_previous == 16'd19 && s.sn_high_previous == 16'd19 &&
          s.highest_sent == 16'd19,
          {"after the 16,384th packet: ", state_text(s)});
    send_and_check("R after the limit", flow[20], PACKET_IR_DYN, CONTEXT_STATIC, 1);
    stale = int'(model.global_counter[GCNT_FB_IGNORE_STALE]);
    apply(id, FB_ACK, FB_MODE_R, 16'd19);
    check(int'(model.global_counter[GCNT_FB_IGNORE_STALE]) == stale + 1 &&
          model.compressor_of(id).state == CONTEXT_STATIC, "an ACK of the limit packet confirmed");
    apply(id, FB_ACK, FB_MODE_R, 16'd20);
    send_and_check("R after the ACK of SN 20", flow[21], PACKET_COMPRESSED, CONTEXT_FULL, 1);

    // back to U: L IR-DYNs, and NACKs ignored
    apply(id, FB_ACK, FB_MODE_U, 16'd21);
    for (int i = 22; i < 26; i++)
      send_and_check("U announce", flow[i], PACKET_IR_DYN, i < 25 ? CONTEXT_STATIC : CONTEXT_FULL,
                     i - 21);
    apply(id, FB_NACK, FB_MODE_U, 16'd0);
    send_and_check("U after a NACK", flow[26], PACKET_COMPRESSED, CONTEXT_FULL, 5);
    check(model.global_counter[GCNT_MODE_CHANGES] == 2,
          $sformatf("%0d mode changes, expected 2", model.global_counter[GCNT_MODE_CHANGES]));

    // twelve readout words, the highest SN sent in word 11
    void'(model.write_register(REG_CTX_ID, 32'(id)));
    void'(model.write_register(REG_CTX_CMD, 32'd3));
    model.run_pending_operation();
    model.operation_seen_done();
    check(model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(40)).data ==
          {12'd5, 4'd1, 16'd22} &&
          model.read_register(REG_CTX_STATE_BASE).data[3:2] == 2'(MODE_U) &&
          model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(44)).data == 32'd26 &&
          model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(48)).resp == RESP_SLVERR,
          $sformatf("readout words 0, 10 and 11: %08h %08h %08h",
                    model.read_register(REG_CTX_STATE_BASE).data,
                    model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(40)).data,
                    model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(44)).data));
    s = model.compressor_of(id);
    s.unacknowledged = 'h2ABC;
    model.write_state(int'(id), pack_compressor(s));
    void'(model.write_register(REG_CTX_CMD, 32'd3));
    model.run_pending_operation();
    model.operation_seen_done();
    check(model.read_register(REG_CTX_STATE_BASE).data[21:20] == 2'b10 &&
          model.read_register(REG_CTX_STATE_BASE + AXIL_ADDR_W'(40)).data[31:20] == 12'hABC,
          "unacknowledged count 2ABC split over words 0 and 10");
  endfunction

  // new TTL and an IP ID moved by a fixed step, with the header checksum made good again
  function automatic void retouch(pmap_frame frame, int ttl, int id_shift);
    byte unsigned header[$];
    bit [15:0] checksum;
    frame.data[8] = 8'(ttl);
    {frame.data[4], frame.data[5]} = 16'({frame.data[4], frame.data[5]} + 16'(id_shift));
    frame.data[10] = 8'h00;
    frame.data[11] = 8'h00;
    for (int i = 0; i < 20; i++) header.push_back(frame.data[i]);
    checksum = ipv4_checksum(header);
    {frame.data[10], frame.data[11]} = checksum;
  endfunction

  // R: a dynamic change moves the pending SN and clears the count, an offset change moves the
  // pending SN and keeps the offsets in every packet until an ACK
  function automatic void reliable_changes();
    pmap_frame flow[$];
    pmap_expect outcome;
    compressor_state_t s;
    ctx_id_t id;

    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    udp_flow(flow);
    if (flow.size() < 14) begin
      check(1'b0, "model_flows holds too few UDP frames");
      return;
    end
    for (int i = 5; i < flow.size(); i++) retouch(flow[i], 33, i < 8 ? 0 : 100);
    outcome = model.predict(flow[0], model.bank_active);
    id = outcome.meta.ctx_id;
    for (int i = 1; i < 4; i++) void'(model.predict(flow[i], model.bank_active));
    apply(id, FB_ACK, FB_MODE_R, 16'd3);
    send_and_check("R IR-DYN after the mode change", flow[4], PACKET_IR_DYN, CONTEXT_STATIC, 1);
    apply(id, FB_ACK, FB_MODE_R, 16'd4);

    // dynamic change
    send_and_check("R TTL change", flow[5], PACKET_IR_DYN, CONTEXT_STATIC, 1);
    s = model.compressor_of(id);
    check(s.pending_sn == 16'd5 && s.update_repeat == 4, {"after the TTL change: ", state_text(s)});
    send_and_check("R after the TTL change", flow[6], PACKET_IR_DYN, CONTEXT_STATIC, 2);
    apply(id, FB_ACK, FB_MODE_R, 16'd6);
    send_and_check("R after the ACK of the change", flow[7], PACKET_COMPRESSED, CONTEXT_FULL, 1);

    // offset change, carried until an ACK
    for (int i = 8; i < 11; i++) begin
      outcome = model.predict(flow[i], model.bank_active);
      s = model.compressor_of(id);
      check(outcome.data[2][7:6] == 2'(PACKET_COMPRESSED) && outcome.data[2][3:0] == 4'd5 &&
            s.offset_repeat == 4 && s.pending_sn == 16'd8 && s.unacknowledged == i - 6,
            $sformatf("R packet %0d after the IP ID offset change: %s, %s", i, outcome.note,
                      state_text(s)));
    end
    apply(id, FB_ACK, FB_MODE_R, 16'd9);
    check(model.compressor_of(id).offset_repeat == 0, "R ACK left the offset repeat");
    outcome = model.predict(flow[11], model.bank_active);
    check(outcome.data[2][3:0] == 4'd2, $sformatf("R after the ACK of the offset: %s", outcome.note));
  endfunction

  // O at the far end: ACKs for IRs, NACKs at failure counts 1, 2 and 4, the failure limit,
  // STATIC-NACK for a failing IR-DYN and for a CID without a context
  function automatic void decompressor_events();
    pmap_frame flow[$];
    pmap_expect sent[$];
    pmap_expect restored;
    byte unsigned data[];
    ctx_id_t id;
    ctx_id_t far;
    decompressor_state_t d;
    compressor_state_t s;
    int index;

    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    profile_word(PROFILE_UDP, 4, 32'h10 | (32'h0020 << 16));
    decompressor_mode(MODE_O, 0);
    udp_flow(flow);
    if (flow.size() < 20) begin
      check(1'b0, "model_flows holds too few UDP frames");
      return;
    end

    // first IR with mode U, answered with an ACK asking for O
    sent.push_back(model.predict(flow[0], model.bank_active));
    id = sent[0].meta.ctx_id;
    restored = model.predict(carry(sent[0].data, "o", 0), model.bank_active);
    far = restored.meta.ctx_id;
    check_element("O ACK for the first IR", restored, 1'b1,
                  element_of(id, FB_ACK, FB_MODE_O, 4'd1, 16'd0, CARRIER_DECOMPRESS));
    void'(model.feedback_element(restored.feedback, 0, 0));
    s = model.compressor_of(id);
    check(s.mode == MODE_O && s.state == CONTEXT_NONE && s.update_repeat == 4 &&
          s.pending_sn == 16'd1, {"compressor after the ACK asking for O: ", state_text(s)});

    // the second IR carries O, and its ACK confirms
    sent.push_back(model.predict(flow[1], model.bank_active));
    check(sent[1].data[2][5:4] == 2'(MODE_O), "second IR does not carry mode O");
    restored = model.predict(carry(sent[1].data, "o", 1), model.bank_active);
    check_element("O ACK for the second IR", restored, 1'b1,
                  element_of(id, FB_ACK, FB_MODE_O, 4'd1, 16'd1, CARRIER_DECOMPRESS));
    void'(model.feedback_element(restored.feedback, 0, 0));
    check(model.compressor_of(id).state == CONTEXT_FULL, "O ACK of an IR did not move to full");

    // compressed packets pass quietly, then three fail and the limit F = 3 is reached
    for (int i = 2; i < 8; i++) begin
      sent.push_back(model.predict(flow[i], model.bank_active));
      check(sent[i].data[2][7:6] == 2'(PACKET_COMPRESSED) && sent[i].data[2][3:0] == 4'd5,
            $sformatf("packet %0d is %s, expected format 5", i, sent[i].note));
      data = sent[i].data;
      if (i >= 4 && i < 7) data[6] ^= 8'hFF;
      restored = model.predict(carry(data, "o", i), model.bank_active);
      case (i)
        2, 3: check_element($sformatf("O pass %0d", i), restored, 1'b0, '0);
        4, 5: check_element($sformatf("O failure %0d", i - 3), restored, 1'b1,
                            element_of(id, FB_NACK, FB_MODE_O, 4'd1, 16'd3, CARRIER_DECOMPRESS));
        6: check_element("O failure 3", restored, 1'b0, '0);
        default: check_element("O context-state drop as failure 4", restored, 1'b1,
                               element_of(id, FB_NACK, FB_MODE_O, 4'd1, 16'd3,
                                          CARRIER_DECOMPRESS));
      endcase
      check((i >= 4 && i < 7) ? restored.meta.reason == REASON_DROP_CRC :
            i == 7 ? restored.meta.reason == REASON_DROP_CTX_STATE : !restored.drop,
            $sformatf("packet %0d at the far end: %s", i, restored.describe()));
    end
    d = model.decompressor_of(far);
    check(d.failures == 4 && d.state == CONTEXT_STATIC,
          $sformatf("far end failure count %0d state %0d, expected 4 and 1", d.failures, d.state));

    // the NACK brings an IR-DYN, which passes and is acknowledged
    apply(id, FB_NACK, FB_MODE_O, 16'd3);
    sent.push_back(model.predict(flow[8], model.bank_active));
    check(sent[8].data[2][7:6] == 2'(PACKET_IR_DYN) && sent[8].data[7] == 8'h11,
          $sformatf("after the NACK: %s, byte 7 %02h", sent[8].note, sent[8].data[7]));
    restored = model.predict(carry(sent[8].data, "o", 8), model.bank_active);
    check_element("O ACK for the IR-DYN", restored, 1'b1,
                  element_of(id, FB_ACK, FB_MODE_O, 4'd1, 16'd8, CARRIER_DECOMPRESS));
    check(model.decompressor_of(far).failures == 0, "failure count not cleared by the IR-DYN");

    // a failing IR-DYN and a CID without a context
    sent.push_back(model.predict(flow[9], model.bank_active));
    data = sent[9].data;
    data[29] ^= 8'hFF;
    restored = model.predict(carry(data, "o", 9), model.bank_active);
    check_element("O failing IR-DYN", restored, 1'b1,
                  element_of(id, FB_STATIC_NACK, FB_MODE_O, 4'd1, 16'd8, CARRIER_DECOMPRESS));
    data = sent[7].data;
    data[1] ^= 8'h55;
    restored = model.predict(carry(data, "o", 7), model.bank_active);
    check(restored.meta.reason == REASON_DROP_NO_CTX, {"unknown CID: ", restored.describe()});
    check_element("O unknown CID", restored, 1'b1,
                  element_of(ctx_id_t'(id ^ 15'h55), FB_STATIC_NACK, FB_MODE_O, 4'd0, 16'd0,
                             CARRIER_DECOMPRESS));

    // the failure count wraps from 255 to 240, with an element only at 240
    index = model.index_of(far);
    d = model.decompressor_of(far);
    d.failures = 254;
    d.state = CONTEXT_STATIC;
    model.write_state(index, pack_decompressor(d));
    for (int i = 0; i < 2; i++) begin
      restored = model.predict(carry(sent[7].data, "o", 7), model.bank_active);
      d = model.decompressor_of(far);
      if (i == 0) begin
        check(d.failures == 255, $sformatf("failure count %0d, expected 255", d.failures));
        check_element("O failure 255", restored, 1'b0, '0);
      end else begin
        check(d.failures == 240, $sformatf("failure count %0d, expected 240", d.failures));
        check_element("O failure 240", restored, 1'b1,
                      element_of(id, FB_NACK, FB_MODE_O, 4'd1, 16'd8, CARRIER_DECOMPRESS));
      end
    end

    // U keeps counting but sends nothing
    decompressor_mode(MODE_U, 0);
    restored = model.predict(carry(sent[7].data, "u", 7), model.bank_active);
    check_element("U failure", restored, 1'b0, '0);
    check(restored.meta.reason == REASON_DROP_CTX_STATE && model.decompressor_of(far).failures == 240,
          "U context-state drop counted as a failure");
  endfunction

  // ACK count: the interval of R, 0 acting as 1, and the mismatch ACK at 16
  function automatic void ack_count_rules();
    decompressor_state_t s;
    profile_t profile;
    pmap_expect outcome;
    pmap_frame frame;
    int sent;
    byte unsigned data[];

    data = new[1];
    frame = new(1, CARRIER_DECOMPRESS, 1'b1, 0, data, "ack", 0);
    profile.feedback_mode = MODE_R;
    profile.ack_interval = 3;
    s = unpack_decompressor('0);
    s.mode_seen = 2'(MODE_R);
    s.incarnation_seen = 4'd6;
    sent = 0;
    for (int i = 1; i <= 9; i++) begin
      outcome = new(frame, 0);
      model.decide_pass(outcome, s, profile, 1'b0, 16'(i), 15'h123);
      if (outcome.feedback_valid) sent++;
      check(outcome.feedback_valid == (i % 3 == 0) && s.ack_count == i % 3,
            $sformatf("R interval 3, passing packet %0d: element %0b, ACK count %0d", i,
                      outcome.feedback_valid, s.ack_count));
    end
    check(outcome.feedback == element_of(15'h123, FB_ACK, FB_MODE_R, 4'd6, 16'd9,
                                         CARRIER_DECOMPRESS), "fields of the R ACK");

    // an interval of 0 in the profile word acts as 1
    model = new();
    loss_window = MODES_LOSS_WINDOW;
    program_tables();
    decompressor_mode(MODE_R, 0);
    profile = model.profile_of(model.bank_active, PROFILE_DECOMPRESS);
    check(profile.ack_interval == 1 && profile.feedback_mode == MODE_R,
          "profile word 2 of R with interval 0");
    decompressor_mode(3, 7);
    profile = model.profile_of(model.bank_active, PROFILE_DECOMPRESS);
    check(profile.ack_interval == 7 && profile.feedback_mode == MODE_U,
          "profile word 2 with mode 3 and interval 7");

    // a mismatch in U: at once for IR and IR-DYN, else every 16 passes
    profile.feedback_mode = MODE_U;
    s.mode_seen = 2'(MODE_O);
    s.ack_count = 14;
    outcome = new(frame, 0);
    model.decide_pass(outcome, s, profile, 1'b0, 16'd1, 15'h123);
    check(!outcome.feedback_valid && s.ack_count == 15, "mismatch ACK at 15");
    outcome = new(frame, 0);
    model.decide_pass(outcome, s, profile, 1'b0, 16'd2, 15'h123);
    check(outcome.feedback == element_of(15'h123, FB_ACK, FB_MODE_U, 4'd6, 16'd2,
                                         CARRIER_DECOMPRESS) && outcome.feedback_valid &&
          s.ack_count == 0, "mismatch ACK at 16");
    outcome = new(frame, 0);
    model.decide_pass(outcome, s, profile, 1'b1, 16'd3, 15'h123);
    check(outcome.feedback_valid && outcome.feedback.mode == FB_MODE_U && s.ack_count == 0,
          "mismatch ACK for an IR-DYN");
    s.mode_seen = 2'(MODE_U);
    outcome = new(frame, 0);
    model.decide_pass(outcome, s, profile, 1'b1, 16'd4, 15'h123);
    check(!outcome.feedback_valid && s.ack_count == 1, "U IR-DYN without a mismatch");
    s.ack_count = 255;
    outcome = new(frame, 0);
    model.decide_pass(outcome, s, profile, 1'b0, 16'd5, 15'h123);
    check(s.ack_count == 255, "ACK count past 255");
  endfunction

  // R loop through the model alone: every element goes straight back to the compressor
  function automatic void reliable_loop();
    pmap_frame flow[$];
    pmap_expect compressed;
    pmap_expect restored;
    int acks;
    int rebuilt;
    bit pattern;

    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    profile_word(PROFILE_UDP, 4, 32'h10 | (32'h0020 << 16));
    decompressor_mode(MODE_R, 3);
    udp_flow(flow);
    acks = 0;
    rebuilt = 0;
    pattern = 1'b1;
    foreach (flow[i]) begin
      compressed = model.predict(flow[i], model.bank_active);
      restored = model.predict(carry(compressed.data, "r", i), model.bank_active);
      if (restored.data == flow[i].data) rebuilt++;
      if (restored.feedback_valid) begin
        acks++;
        void'(model.feedback_element(restored.feedback, 0, 0));
      end

      // IRs 0 and 1 draw ACKs, then every third compressed packet
      if (restored.feedback_valid != (i < 2 || (i - 1) % 3 == 0)) pattern = 1'b0;
      if ((i < 2) != (compressed.data[2][7:6] == 2'(PACKET_IR))) pattern = 1'b0;
    end
    check(pattern && rebuilt == flow.size() && model.global_counter[GCNT_MODE_CHANGES] == 1 &&
          model.global_counter[GCNT_FB_IGNORE_STALE] == 0,
          $sformatf("R loop: %0d of %0d rebuilt, %0d ACKs, pattern %0b, %0d mode changes, %0d stale",
                    rebuilt, flow.size(), acks, pattern, model.global_counter[GCNT_MODE_CHANGES],
                    model.global_counter[GCNT_FB_IGNORE_STALE]));
  endfunction

  // 32 places, a drop when full at the start of the cycle, counts by kind at the handshake
  function automatic void output_fifo_rules();
    fb_element_t sent;
    bit found;
    model = new();
    for (int i = 0; i < 32; i++)
      void'(model.feedback_output_cycle(1'b1, element_of(ctx_id_t'(i), fb_kind_e'(i % 3),
                                                           FB_MODE_O, 4'd1, 16'(i)), 1'b0, sent));
    check(model.feedback_output_held() == 32 && model.global_counter[GCNT_FB_TX_DROP] == 0,
          "32 elements did not all enter");
    found = model.feedback_output_cycle(1'b1, element_of(ctx_id_t'(32), FB_ACK, FB_MODE_O, 4'd1,
                                                         16'd32), 1'b1, sent);
    check(found && sent.cid == 0 && model.feedback_output_held() == 31 &&
          model.global_counter[GCNT_FB_TX_DROP] == 1 && model.irq_status[IRQ_FB_DROP_BIT] &&
          model.global_counter[GCNT_FB_TX_ACK] == 1,
          "an element offered to a full FIFO while the oldest left");
    void'(model.feedback_output_cycle(1'b1, element_of(ctx_id_t'(33), FB_NACK, FB_MODE_O, 4'd1,
                                                       16'd33), 1'b0, sent));
    check(model.feedback_output_held() == 32, "an element offered after a place freed");
    for (int i = 1; i < 33; i++) begin
      found = model.feedback_output_cycle(1'b0, '0, 1'b1, sent);
      check(found && int'(sent.cid) == (i < 32 ? i : 33), $sformatf("element %0d left as %0d", i,
                                                                    sent.cid));
    end
    check(!model.feedback_output_cycle(1'b0, '0, 1'b1, sent), "an element left an empty FIFO");
    check(model.global_counter[GCNT_FB_TX_ACK] == 11 && model.global_counter[GCNT_FB_TX_NACK] == 12 &&
          model.global_counter[GCNT_FB_TX_STATIC_NACK] == 10,
          $sformatf("sent counts %0d %0d %0d, expected 11 12 10",
                    model.global_counter[GCNT_FB_TX_ACK], model.global_counter[GCNT_FB_TX_NACK],
                    model.global_counter[GCNT_FB_TX_STATIC_NACK]));
    model.reset();
    check(model.feedback_output_held() == 0, "output FIFO after reset");
  endfunction

  // one packet of the UDP flow on a state written ahead of it, checked for the blocks it leaves
  function automatic void block_case(string name, ctx_id_t id, compressor_state_t given,
                                     pmap_frame frame, int count, bit [15:0] low_previous,
                                     bit [15:0] high_previous, bit [15:0] low, bit [15:0] high);
    compressor_state_t s;
    model.write_state(int'(id), pack_compressor(given));
    void'(model.predict(frame, model.bank_active));
    s = model.compressor_of(id);
    check(s.block_count == count && s.sn_low_previous == low_previous &&
          s.sn_high_previous == high_previous && (count == 0 || (s.sn_low == low &&
                                                                s.sn_high == high)),
          $sformatf("%s: %s, expected blocks %0d sn %0d-%0d / %0d-%0d", name, state_text(s), count,
                    low_previous, high_previous, low, high));
  endfunction

  // blocks that close at a count of L or more, the pending SN of a change, and the ACKs that
  // rotate the blocks in R
  function automatic void window_rules();
    pmap_frame flow[$];
    pmap_expect outcome;
    compressor_state_t given;
    compressor_state_t want;
    ctx_id_t id;

    // pending SN of a change against the range 100 to 105
    model = new();
    given = worked_state(MODE_U);
    check(model.change_pending_sn(given, 16'd106) == 16'd106 &&
          model.change_pending_sn(given, 16'd110) == 16'd110 &&
          model.change_pending_sn(given, 16'h8069) == 16'h8069 &&
          model.change_pending_sn(given, 16'h806A) == 16'd106 &&
          model.change_pending_sn(given, 16'd105) == 16'd106 &&
          model.change_pending_sn(given, 16'd104) == 16'd106 &&
          model.change_pending_sn(given, 16'd90) == 16'd106,
          "pending SN of a change against the range 100 to 105");
    given.block_count = 0;
    given.highest_sent = 16'd103;
    check(model.change_pending_sn(given, 16'd104) == 16'd104 &&
          model.change_pending_sn(given, 16'd103) == 16'd104,
          "pending SN of a change with 103 sent last");

    // 105 sent before a backward step, and the range down to the previous block 100 to 103
    given.highest_sent = 16'd105;
    check(model.change_pending_sn(given, 16'd104) == 16'd106 &&
          model.change_pending_sn(given, 16'd106) == 16'd106,
          "pending SN of a change once 105 has left the range");

    // R ACKs that confirm, with and without a rotation
    given = worked_state(MODE_R);
    given.state = CONTEXT_STATIC;
    given.update_repeat = 4;
    want = given;
    want.state = CONTEXT_FULL;
    want.update_repeat = 0;
    want.offset_repeat = 0;
    want.pending_sn = 16'd105;
    want.unacknowledged = 0;
    want.block_count = 0;
    want.sn_low_previous = 16'd104;
    want.sn_high_previous = 16'd105;
    element_case("R ACK at the current block's highest SN", given,
                 element_of(0, FB_ACK, FB_MODE_R, 5, 105), want);
    given.sn_high_previous = 16'd104;
    want = given;
    want.state = CONTEXT_FULL;
    want.update_repeat = 0;
    want.offset_repeat = 0;
    want.pending_sn = 16'd104;
    want.unacknowledged = 0;
    element_case("R ACK in the current block at the previous block's highest SN", given,
                 element_of(0, FB_ACK, FB_MODE_R, 5, 104), want);
    given.sn_high_previous = 16'd107;
    given.highest_sent = 16'd107;
    want.sn_high_previous = 16'd107;
    want.highest_sent = 16'd107;
    want.pending_sn = 16'd106;
    element_case("R ACK between the current block and the previous block's highest SN", given,
                 element_of(0, FB_ACK, FB_MODE_R, 5, 106), want);
    want.pending_sn = 16'd105;
    element_case("R ACK in the current block below the previous block's highest SN", given,
                 element_of(0, FB_ACK, FB_MODE_R, 5, 105), want);

    // counts left above L by a commit that lowered it, on the UDP flow with L = 4
    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    udp_flow(flow);
    if (flow.size() < 10) begin
      check(1'b0, "model_flows holds too few UDP frames");
      return;
    end
    outcome = model.predict(flow[0], model.bank_active);
    id = outcome.meta.ctx_id;
    for (int i = 1; i < 5; i++) void'(model.predict(flow[i], model.bank_active));
    given = model.compressor_of(id);
    check(given.state == CONTEXT_FULL && given.block_count == 1 && given.sn_low == 16'd4 &&
          given.sn_low_previous == 16'd0 && given.sn_high_previous == 16'd3,
          {"UDP flow after five packets: ", state_text(given)});
    given.block_count = 9;
    block_case("U count of 9", id, given, flow[5], 0, 16'd4, 16'd5, 16'd0, 16'd0);
    given = model.compressor_of(id);
    given.block_count = 31;
    given.sn_low = 16'd6;
    given.sn_high = 16'd6;
    block_case("U count of 31", id, given, flow[6], 0, 16'd6, 16'd6, 16'd0, 16'd0);
    given = model.compressor_of(id);
    given.mode = MODE_R;
    given.block_count = 9;
    given.sn_low = 16'd7;
    given.sn_high = 16'd7;
    block_case("R count of 9", id, given, flow[7], 9, 16'd6, 16'd6, 16'd7, 16'd7);
    given = model.compressor_of(id);
    given.block_count = 3;
    block_case("R count of 3", id, given, flow[8], 4, 16'd6, 16'd6, 16'd7, 16'd8);
    block_case("R count of 4", id, model.compressor_of(id), flow[9], 4, 16'd6, 16'd6, 16'd7,
               16'd9);
  endfunction

  // SN 60 written as sent before a backward step, which the flow's own packets never reach, so
  // a change that follows takes 61 as its pending SN and the late ACK of SN 60 is stale
  function automatic void highest_sent_rules();
    pmap_frame flow[$];
    compressor_state_t s;
    ctx_id_t id;
    int stale;

    loss_window = MODES_LOSS_WINDOW;
    model = new();
    program_tables();
    udp_flow(flow);
    if (flow.size() < 16) begin
      check(1'b0, "model_flows holds too few UDP frames");
      return;
    end
    for (int i = 14; i < flow.size(); i++) retouch(flow[i], 33, 0);

    // four IRs, then O announced in four IR-DYNs
    id = model.predict(flow[0], model.bank_active).meta.ctx_id;
    for (int i = 1; i < 4; i++) void'(model.predict(flow[i], model.bank_active));
    apply(id, FB_ACK, FB_MODE_O, 16'd3);
    for (int i = 4; i < 8; i++) send_and_check("O IR-DYN", flow[i], PACKET_IR_DYN,
                                               i < 7 ? CONTEXT_STATIC : CONTEXT_FULL, i - 3);
    s = model.compressor_of(id);
    check(s.highest_sent == 16'd7 && s.pending_sn == 16'd4, {"after SN 7: ", state_text(s)});

    // blocks rotate below the highest SN sent and leave it
    s.highest_sent = 16'd60;
    model.write_state(int'(id), pack_compressor(s));
    for (int i = 8; i < 14; i++) send_and_check("O below SN 60", flow[i], PACKET_COMPRESSED,
                                                CONTEXT_FULL, i - 3);
    s = model.compressor_of(id);
    check(s.highest_sent == 16'd60 && s.sn_high == 16'd13 && s.sn_low_previous == 16'd8 &&
          s.sn_high_previous == 16'd11, {"after SN 13: ", state_text(s)});

    // the TTL change and the late ACKs
    send_and_check("O TTL change", flow[14], PACKET_IR_DYN, CONTEXT_STATIC, 1);
    s = model.compressor_of(id);
    check(s.pending_sn == 16'd61 && s.highest_sent == 16'd60 && s.update_repeat == 3,
          {"after the TTL change: ", state_text(s)});
    stale = int'(model.global_counter[GCNT_FB_IGNORE_STALE]);
    apply(id, FB_ACK, FB_MODE_O, 16'd60);
    apply(id, FB_ACK, FB_MODE_O, 16'd14);
    s = model.compressor_of(id);
    check(int'(model.global_counter[GCNT_FB_IGNORE_STALE]) == stale + 2 &&
          s.state == CONTEXT_STATIC && s.update_repeat == 3 && s.pending_sn == 16'd61,
          {"after the ACKs of SN 60 and 14: ", state_text(s)});
    apply(id, FB_NACK, FB_MODE_O, 16'd0);
    s = model.compressor_of(id);
    check(s.pending_sn == 16'd61 && s.update_repeat == 4, {"after a NACK: ", state_text(s)});
  endfunction

  function automatic void modes_rules();
    tag_rules();
    compressor_events();
    window_rules();
    highest_sent_rules();
    reliable_packets();
    reliable_changes();
    decompressor_events();
    ack_count_rules();
    reliable_loop();
    output_fifo_rules();
  endfunction
