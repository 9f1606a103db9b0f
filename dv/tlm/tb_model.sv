module tb_model;

  import pmap_pkg::*;
  import pmap_model_pkg::*;
  import pmap_model_crc_pkg::*;
  import pmap_model_fields_pkg::*;
  import pmap_model_context_pkg::*;
  import pmap_top_tb_pkg::*;

  // integer arguments are used in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CARRIER_COMPRESS = 20;
  localparam int CARRIER_DECOMPRESS = 21;
  localparam int WRAP_FLOW_FIRST_LOST = 20;
  localparam int WRAP_FLOW_LOST = 16;
  localparam int PROFILE_DECOMPRESS = 4;
  localparam int CRC_CHECK[CRC_WIDTHS] = '{'h6, 'h53, 'hD0, 'hCBF43926};

  pmap_context_model model;
  string             case_folder;
  int                errors;
  int                checks;
  int                loss_window;

  function automatic void check(bit condition, string message);
    checks++;
    if (condition) return;
    errors++;
    if (errors <= 30) $display("ERROR %s", message);
  endfunction

  function automatic string hex_of(byte unsigned data[]);
    string text;
    text = "";
    foreach (data[i]) text = {text, $sformatf("%02h", data[i])};
    return text;
  endfunction

  // example CRC settings of the interface specification, by width index
  function automatic void write_crc_settings();
    logic [31:0] setting[CRC_WIDTHS][CRC_REG_WORDS];
    setting[0] = '{32'h3, 32'h7, 32'h0, 32'h3};
    setting[1] = '{32'h4F, 32'h7F, 32'h0, 32'h3};
    setting[2] = '{32'h07, 32'hFF, 32'h0, 32'h3};
    setting[3] = '{32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h3};
    for (int i = 0; i < int'(CRC_WIDTHS); i++)
      for (int w = 0; w < int'(CRC_REG_WORDS); w++)
        void'(model.write_register(REG_CRC_BASE + AXIL_ADDR_W'(i * CRC_STRIDE + 4 * w),
                                   setting[i][w]));
  endfunction

  function automatic void write_parser_rule(int index, int state, logic [15:0] lookahead,
                                            logic [15:0] mask, layer_e layer,
                                            len_mode_e length_mode, int fixed_length,
                                            int next_state, int lookahead_offset);
    parser_entry_t entry;
    logic [PARSER_ENTRY_WORDS*32-1:0] raw;
    entry = '0;
    entry.valid = 1'b1;
    entry.key.state = PARSER_STATE_W'(state);
    entry.key.lookahead = lookahead;
    entry.mask.state = '1;
    entry.mask.lookahead = mask;
    entry.action.layer = layer;
    entry.action.length_mode = length_mode;
    entry.action.fixed_length = 8'(fixed_length);
    entry.action.next_state = PARSER_STATE_W'(next_state);
    entry.action.lookahead_offset = 6'(lookahead_offset);
    entry.action.done = next_state == 15;
    raw = entry;
    for (int w = 0; w < int'(PARSER_ENTRY_WORDS); w++)
      void'(model.write_register(REG_PARSER_BASE + AXIL_ADDR_W'(index * PARSER_STRIDE + 4 * w),
                                 raw[32*w+:32]));
  endfunction

  // the example parser program of the interface specification
  function automatic void write_parser();
    write_parser_rule(0, 0, 16'h4000, 16'hF000, LAYER_IPV4, LEN_IHL, 0, 1, 8);
    write_parser_rule(1, 0, 16'h6000, 16'hF000, LAYER_IPV6, LEN_FIXED, 40, 2, 6);
    write_parser_rule(2, 0, 16'h8000, 16'h8000, LAYER_COMP, LEN_FIXED, 0, 4, 2);
    write_parser_rule(3, 1, 16'h0011, 16'h00FF, LAYER_UDP, LEN_FIXED, 8, 3, 2);
    write_parser_rule(4, 1, 16'h0000, 16'h0000, LAYER_NONE, LEN_FIXED, 0, 15, 0);
    write_parser_rule(5, 2, 16'h1100, 16'hFF00, LAYER_UDP, LEN_FIXED, 8, 3, 2);
    write_parser_rule(6, 2, 16'h0000, 16'h0000, LAYER_NONE, LEN_FIXED, 0, 15, 0);
    write_parser_rule(7, 3, 16'h138C, 16'hFFFF, LAYER_RTP, LEN_FIXED, 12, 15, 0);
    write_parser_rule(8, 3, 16'h0000, 16'h0000, LAYER_NONE, LEN_FIXED, 0, 15, 0);
    write_parser_rule(9, 4, 16'h8000, 16'hC000, LAYER_NONE, LEN_FIXED, 16, 0, 16);
    write_parser_rule(10, 4, 16'h0000, 16'h0000, LAYER_NONE, LEN_FIXED, 0, 15, 0);
  endfunction

  function automatic void write_class(int index, bit ipv6, int protocol, int dst_port,
                                      int profile);
    class_key_t key;
    class_key_t mask;
    class_result_t result;
    class_entry_t entry;
    logic [CLASS_ENTRY_WORDS*32-1:0] raw;
    key = '0;
    mask = '0;
    key.carrier = CARRIER_W'(CARRIER_COMPRESS);
    mask.carrier = '1;
    key.ip_version6 = ipv6;
    mask.ip_version6 = 1'b1;
    if (protocol >= 0) begin
      key.protocol = 8'(protocol);
      mask.protocol = '1;
    end
    if (dst_port >= 0) begin
      key.dst_port = 16'(dst_port);
      mask.dst_port = '1;
    end
    result = '0;
    result.valid = 1'b1;
    result.mode = MODE_COMPRESS;
    result.profile = PROFILE_W'(profile);
    entry = '0;
    entry.key = (CLASS_KEY_WORDS * 32)'(key);
    entry.mask = (CLASS_KEY_WORDS * 32)'(mask);
    entry.result = 32'(result);
    raw = entry;
    for (int w = 0; w < int'(CLASS_ENTRY_WORDS); w++)
      void'(model.write_register(REG_CLASS_BASE + AXIL_ADDR_W'(index * CLASS_STRIDE + 4 * w),
                                 raw[32*w+:32]));
  endfunction

  function automatic void write_profile(int index, int kind, bit ipv6, int refresh_packets,
                                        int refresh_time, int stride, logic [15:0] format_mask,
                                        int min_sn_width);
    logic [31:0] word[PROFILE_WORDS];
    foreach (word[w]) word[w] = '0;
    word[0] = 32'(kind) | (32'(ipv6) << 2) | (32'(loss_window) << 8) | (32'(3) << 16);
    word[1] = 32'(refresh_packets) | (32'(refresh_time) << 16);
    word[2] = 32'(stride) << 16;
    word[3] = 32'(120) | (32'(1500) << 16);
    word[4] = 32'h10 | (32'(format_mask) << 16);
    word[5] = 32'(min_sn_width) | (32'(4) << 8);
    word[6] = 32'(100);
    for (int w = 0; w < int'(PROFILE_WORDS); w++)
      void'(model.write_register(REG_PROFILE_BASE + AXIL_ADDR_W'(index * PROFILE_STRIDE + 4 * w),
                                 word[w]));
  endfunction

  function automatic void write_format(int index, int packet_type, int crc_index,
                                       bit length, bit marker, bit ip_id, int k_sn, int k_ts,
                                       int p_sn, int p_ts);
    logic [31:0] word0;
    word0 = 32'(packet_type) | (32'(crc_index) << 2) | (32'(length) << 4) | (32'(marker) << 5) |
        (32'(ip_id) << 6) | (32'(k_sn) << 8) | (32'(k_ts) << 16);
    void'(model.write_register(REG_FORMAT_BASE + AXIL_ADDR_W'(index * FORMAT_STRIDE), word0));
    void'(model.write_register(REG_FORMAT_BASE + AXIL_ADDR_W'(index * FORMAT_STRIDE + 4),
                               32'(p_sn & 'hFF) | (32'(p_ts & 'hFF) << 8)));
  endfunction

  function automatic logic [31:0] carrier_word(mode_e mode, int profile, int growth);
    carrier_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.mode = mode;
    entry.profile = PROFILE_W'(profile);
    entry.parse_start = '0;
    entry.growth_bytes = 7'(growth);
    return 32'(entry);
  endfunction

  function automatic void program_tables();
    write_crc_settings();
    write_parser();
    write_class(0, 1'b0, 17, 5004, 0);
    write_class(1, 1'b1, 17, 5004, 1);
    write_class(2, 1'b0, 17, -1, 2);
    write_class(3, 1'b0, -1, -1, 3);
    write_profile(0, KIND_RTP, 1'b0, 32, 0, 160, 16'h00FC, 4);
    write_profile(1, KIND_RTP, 1'b1, 0, 0, 320, 16'h00DC, 4);
    write_profile(2, KIND_UDP, 1'b0, 0, 1, 0, 16'h00A4, 4);
    write_profile(3, KIND_IP_ONLY, 1'b0, 12, 0, 0, 16'h0024, 4);
    write_profile(PROFILE_DECOMPRESS, KIND_RTP, 1'b0, 0, 0, 0, 16'h0, 1);
    write_format(0, PACKET_IR, CRC_INDEX_8, 0, 0, 0, 0, 0, 0, 0);
    write_format(1, PACKET_IR_DYN, CRC_INDEX_32, 0, 0, 0, 0, 0, 0, 0);
    write_format(2, PACKET_COMPRESSED, 0, 0, 0, 0, 4, 0, -1, 0);
    write_format(3, PACKET_COMPRESSED, 1, 0, 1, 0, 6, 0, -1, 0);
    write_format(4, PACKET_COMPRESSED, 1, 0, 1, 0, 8, 8, -1, 0);
    write_format(5, PACKET_COMPRESSED, 2, 0, 0, 1, 8, 0, -1, 0);
    write_format(6, PACKET_COMPRESSED, 2, 1, 1, 1, 10, 16, -1, 0);
    write_format(7, PACKET_COMPRESSED, 3, 1, 1, 1, 16, 32, 0, 0);
    void'(model.write_register(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_COMPRESS),
                               carrier_word(MODE_COMPRESS, 0, 16)));
    void'(model.write_register(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_DECOMPRESS),
                               carrier_word(MODE_DECOMPRESS, PROFILE_DECOMPRESS, 64)));
    model.commit_request();
    model.commit_flip();
    model.commit_done();
  endfunction

  // check value of every example CRC setting, and zlib crc32 against Python's
  function automatic void check_crc();
    byte unsigned message[$];
    int descriptor;
    string line;
    string hex;
    int unsigned expected;
    int strings;
    check_string(message);
    for (int i = 0; i < int'(CRC_WIDTHS); i++) begin
      logic [31:0] value;
      value = crc_compute(model.crc_of(model.bank_active, i), message);
      check(value == 32'(CRC_CHECK[i]), $sformatf("CRC-%0d check value %0h, expected %0h",
                                                  crc_width(i), value, CRC_CHECK[i]));
    end
    check(zlib_crc32(message) == 32'hCBF4_3926, "zlib crc32 check value");

    descriptor = $fopen({case_folder, "/model_crc32.txt"}, "r");
    check(descriptor != 0, "cannot read model_crc32.txt");
    if (descriptor == 0) return;
    strings = 0;
    while ($fgets(line, descriptor) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %s", expected, hex) != 2) continue;
      message.delete();
      for (int i = 0; i + 1 < hex.len(); i += 2)
        message.push_back(8'(hex_digit(hex[i]) * 16 + hex_digit(hex[i+1])));
      check(zlib_crc32(message) == expected, $sformatf("crc32 of %s is %08h, expected %08h", hex,
                                                      zlib_crc32(message), expected));
      strings++;
    end
    $fclose(descriptor);
    check(strings >= 8, $sformatf("model_crc32.txt held %0d strings", strings));
  endfunction

  typedef enum int {
    LOSS_PERIODIC,
    LOSS_BURSTS,
    LOSS_WRAP
  } loss_e;

  // the flow of an IPv4 or IPv6 frame, by its addresses
  function automatic string flow_of(pmap_frame frame);
    string text;
    int first;
    int last;
    first = frame.data[0][7:4] == 4'h6 ? 8 : 12;
    last = frame.data[0][7:4] == 4'h6 ? 40 : 20;
    text = "";
    for (int i = first; i < last; i++) text = {text, $sformatf("%02h", frame.data[i])};
    return text;
  endfunction

  // Losses: a short burst in every 23 frames, random bursts of up to one less than the loss
  // window in every flow, or exactly 2^k_sn frames of the IPv6 flow so the SN decodes one
  // interval short and only the wraparound candidate passes.
  function automatic void round_trip(loss_e loss, int window, int seed);
    pmap_frame frames[$];
    pmap_random random;
    int position[string];
    int burst[string];
    string first_flow;
    int count;
    int types[3];
    int delivered;
    int rebuilt;
    int wraps;
    int unsigned wraps_before;
    loss_window = window;
    model = new();
    program_tables();
    random = new(longint'(seed));
    count = read_case(case_folder, "model_flows", frames);
    check(count > 300, $sformatf("model_flows holds %0d frames", count));
    types = '{0, 0, 0};
    delivered = 0;
    rebuilt = 0;
    wraps = 0;
    wraps_before = model.port_counter[1][CNT_REPAIR_WRAP];
    // the IPv6 voice flow has short frames, so it runs on 4-bit SN formats without a length
    foreach (frames[i])
      if (first_flow == "" && frames[i].data[0][7:4] == 4'h6) first_flow = flow_of(frames[i]);
    foreach (frames[i]) begin
      pmap_expect compressed;
      pmap_expect restored;
      pmap_frame carried;
      string flow;
      bit drop;
      frames[i].tod_sample = 64'(i) * 64'd20000;
      compressed = model.predict(frames[i], model.bank_active);
      check(compressed.supported && !compressed.drop &&
            compressed.meta.mode == MODE_COMPRESS && compressed.meta.ctx_valid,
            $sformatf("%s compressed as %s", frames[i].name(), compressed.describe()));
      if (compressed.meta.mode != MODE_COMPRESS) continue;
      types[compressed.data[2][7:6]]++;

      flow = flow_of(frames[i]);
      if (!position.exists(flow)) begin
        position[flow] = 0;
        burst[flow] = 0;
      end
      case (loss)
        LOSS_PERIODIC: drop = i % 23 >= 19 && i % 23 < 18 + window;
        LOSS_BURSTS: begin
          if (burst[flow] > 0) begin
            drop = 1'b1;
            burst[flow]--;
          end else begin
            drop = 1'b0;
            if (random.chance(15)) burst[flow] = 1 + int'(random.below(window - 1));
          end
        end
        default:
        drop = flow == first_flow && position[flow] >= WRAP_FLOW_FIRST_LOST &&
            position[flow] < WRAP_FLOW_FIRST_LOST + WRAP_FLOW_LOST;
      endcase
      position[flow]++;
      if (drop) continue;

      delivered++;
      carried = new(1, CARRIER_DECOMPRESS, 1'b1, 0, compressed.data, "carried", i);
      carried.tod_sample = frames[i].tod_sample;
      restored = model.predict(carried, model.bank_active);
      model.count_release(restored);
      if (restored.meta.crc_outcome == CRC_REPAIR_WRAP) wraps++;
      check(restored.supported && !restored.drop && restored.meta.mode == MODE_DECOMPRESS &&
            (restored.meta.crc_outcome == CRC_PASS ||
             (loss == LOSS_WRAP && flow == first_flow &&
              position[flow] == WRAP_FLOW_FIRST_LOST + WRAP_FLOW_LOST + 1 &&
              restored.meta.crc_outcome == CRC_REPAIR_WRAP)) &&
            restored.meta.format == compressed.meta.format && !restored.meta.length_mismatch,
            $sformatf("%s (%s) decompressed as %s", frames[i].name(), compressed.note,
                      restored.describe()));
      if (restored.data == frames[i].data) rebuilt++;
      else
        check(1'b0, $sformatf("%s (%s) rebuilt\n  %s\nexpected\n  %s", frames[i].name(),
                              compressed.note, hex_of(restored.data), hex_of(frames[i].data)));
    end
    $display("INFO %s L %0d: IR %0d IR-DYN %0d compressed %0d, %0d of %0d rebuilt, %0d wraps",
             loss.name(), window, types[PACKET_IR], types[PACKET_IR_DYN],
             types[PACKET_COMPRESSED], rebuilt, delivered, wraps);
    check(types[PACKET_IR] > 0 && types[PACKET_IR_DYN] > 0 && types[PACKET_COMPRESSED] > count / 3,
          "the flows did not reach every packet type");
    check(rebuilt == delivered && delivered > count / 3, "not every delivered frame was rebuilt");
    check(loss != LOSS_WRAP || (wraps == 1 &&
                                model.port_counter[1][CNT_REPAIR_WRAP] == wraps_before + 1),
          $sformatf("%0d wraparound repairs, expected one", wraps));
  endfunction

  function automatic void misfits();
    pmap_frame frames[$];
    void'(read_case(case_folder, "model_misfits", frames));
    check(frames.size() == 5, "model_misfits should hold five frames");
    foreach (frames[i]) begin
      pmap_expect outcome;
      outcome = model.predict(frames[i], model.bank_active);
      check(outcome.supported && outcome.meta.mode == MODE_PASS &&
            outcome.meta.reason == REASON_PASS_PROFILE && outcome.data == frames[i].data,
            $sformatf("%s gives %s, expected a pass for profile fit", frames[i].name(),
                      outcome.describe()));
    end
  endfunction

  // a context of the IP-only flow that times out one epoch after its last touch
  function automatic void timeouts_and_operations();
    pmap_frame frames[$];
    pmap_frame flow[$];
    pmap_expect outcome;
    key_word_t key;
    state_word_t state;
    longint start;
    longint visit;
    int position;
    int index;
    epoch_count_t expiry;

    model = new();
    program_tables();
    void'(model.write_register(REG_PROFILE_BASE + AXIL_ADDR_W'(3 * PROFILE_STRIDE + 24), 32'h1));
    model.commit_request();
    model.commit_flip();
    model.commit_done();
    void'(read_case(case_folder, "model_flows", frames));
    foreach (frames[i]) if (frames[i].data[0] == 8'h45 && frames[i].data[9] == 8'd47)
      flow.push_back(frames[i]);
    check(flow.size() >= 8, "model_flows holds too few IP-only frames");
    if (flow.size() < 8) return;

    // learn with the pointer at 100 in epoch 5
    start = 5 * longint'(TABLE_LOCATIONS) + 100;
    model.sweep_to(start);
    outcome = model.predict(flow[0], model.bank_active);
    check(outcome.learned && outcome.meta.mode == MODE_COMPRESS, "IP-only flow did not learn");
    check(!outcome.meta.ctx_id[CTX_ID_W-1], "the first context went to the stash");
    index = int'(outcome.meta.ctx_id);
    position = index;
    expiry = epoch_count_t'(5 + 1 + (position < 100 ? 1 : 0));
    check(model.control_readout(outcome.meta.ctx_id, key, state), "readout refused");
    check(key[KEY_VALID] && key[KEY_EXPIRY+:EPOCH_BITS] == expiry && key[31:24] == 8'h80 &&
          key[15:0] == 16'h0 && key[KEY_MODE+:2] == MODE_COMPRESS &&
          key[KEY_CARRIER+:8] == 8'(CARRIER_COMPRESS) && state[1:0] == 2'(CONTEXT_NONE),
          $sformatf("readout key word %h state %h, expected expiry %0d", key[63:0], state[31:0],
                    expiry));

    // the timing-out visit has not happened at its own position, and a touch there moves it on
    visit = longint'(expiry) * longint'(TABLE_LOCATIONS) + longint'(position);
    model.sweep_to(visit);
    outcome = model.predict(flow[1], model.bank_active);
    check(!outcome.learned && outcome.meta.ctx_id == ctx_id_t'(index),
          $sformatf("packet at the visit position missed: %s", outcome.describe()));
    visit += longint'(TABLE_LOCATIONS);
    model.sweep_to(visit);
    outcome = model.predict(flow[2], model.bank_active);
    check(!outcome.learned, "packet one epoch after a touch at the visit missed");
    model.sweep_to(visit + longint'(TABLE_LOCATIONS) + 1);
    outcome = model.predict(flow[3], model.bank_active);
    check(outcome.learned && outcome.data[2][7:6] == 2'(PACKET_IR) &&
          model.global_counter[GCNT_TIMEOUTS] == 1,
          $sformatf("packet after the timing-out visit: %s, timeouts %0d", outcome.describe(),
                    model.global_counter[GCNT_TIMEOUTS]));

    // the relearned entry is counted once, however many passes follow
    model.sweep_to(visit + 3 * longint'(TABLE_LOCATIONS));
    check(model.global_counter[GCNT_TIMEOUTS] == 1,
          $sformatf("%0d timeouts after the relearned entry's passes, expected one",
                    model.global_counter[GCNT_TIMEOUTS]));

    // a delete frees the entry, an insert leaves it in the none state with the master SN at zero
    check(model.control_readout(outcome.meta.ctx_id, key, state), "readout refused");
    check(model.control_delete(key), "delete found no entry");
    check(model.operation_result == {1'b0, outcome.meta.ctx_id, 14'h0, 2'b11},
          $sformatf("CTX_RESULT %08h after deleting a live key", model.operation_result));
    check(!model.control_delete(key) && model.operation_result == '0,
          $sformatf("CTX_RESULT %08h after deleting an absent key", model.operation_result));
    outcome = model.predict(flow[4], model.bank_active);
    check(outcome.learned, "packet after a delete did not learn");
    void'(model.control_readout(outcome.meta.ctx_id, key, state));
    check(model.control_insert(key, model.bank_active), "insert found no room");
    check(model.operation_result == {1'b0, outcome.meta.ctx_id, 14'h0, 2'b11},
          $sformatf("CTX_RESULT %08h after inserting a present key", model.operation_result));
    void'(model.predict(flow[5], model.bank_active));
    outcome = model.predict(flow[6], model.bank_active);
    check(!outcome.learned && outcome.data[2][7:6] == 2'(PACKET_IR) &&
          {outcome.data[4], outcome.data[5]} == 16'h1,
          $sformatf("second packet after an insert: %s", outcome.describe()));
    check(!model.control_readout(ctx_id_t'((1 << (CTX_ID_W - 1)) | int'(STASH_DEPTH)), key, state),
          "readout of a stash index past the stash was not refused");

    // the same readout through the registers, and a second command refused while one waits
    void'(model.write_register(REG_CTX_ID, 32'(outcome.meta.ctx_id)));
    void'(model.write_register(REG_CTX_CMD, 32'd3));
    check(model.write_register(REG_CTX_CMD, 32'd3).resp == RESP_SLVERR,
          "a second context command was accepted while one waits");
    model.run_pending_operation();
    check(!model.read_register(CTX_RESULT_ADDRESS).known,
          "CTX_RESULT predicted before the readout was seen done");
    model.operation_seen_done();
    check(model.read_register(CTX_RESULT_ADDRESS).known &&
          model.read_register(CTX_RESULT_ADDRESS).data == '0, "CTX_RESULT after a readout");
    check(model.control_readout(outcome.meta.ctx_id, key, state), "readout refused");
    for (int w = 1; w < int'(CTX_KEY_WORDS); w++)
      check(model.read_register(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w)).known &&
            model.read_register(REG_CTX_KEY_BASE + AXIL_ADDR_W'(4 * w)).data == key[32*w+:32],
            $sformatf("CTX_KEY word %0d after a readout", w));
    check(model.read_register(REG_CTX_STATE_BASE).data == state[31:0],
          "CTX_STATE word 0 after a readout");
    no_room_insert(key);
  endfunction

  // with the key's four locations and the whole stash live, an insert places nothing
  localparam int SOURCE_LOW = KEY_SRC_ADDR + 96;

  function automatic void no_room_insert(key_word_t key);
    int location[WAYS];
    key_word_t target;
    key_word_t filler;
    key_word_t found;
    state_word_t state;
    bit room;
    int tries;
    target = key;
    target[SOURCE_LOW+:32] = ~key[SOURCE_LOW+:32];
    filler = key;
    filler[KEY_VALID] = 1'b1;
    filler[KEY_EXPIRY+:EPOCH_BITS] = model.sweep_epoch + 100;
    model.locations_of(target, location);
    foreach (location[w]) model.write_key(location[w], filler);
    for (int s = 0; s < int'(STASH_DEPTH); s++) model.write_key(int'(TABLE_LOCATIONS) + s, filler);
    model.irq_status = '0;
    check(!model.control_insert(target, model.bank_active) && model.operation_result == '0 &&
          model.irq_status[IRQ_NO_ROOM_BIT], $sformatf(
          "insert with no room: CTX_RESULT %08h, IRQ_STATUS %02h", model.operation_result,
          model.irq_status));

    // a new key with a free location among its own
    tries = 0;
    do begin
      target[SOURCE_LOW+:32] = target[SOURCE_LOW+:32] + 1;
      model.locations_of(target, location);
      room = 1'b0;
      foreach (location[w]) if (!model.live(location[w])) room = 1'b1;
      tries++;
    end while (!room && tries < 100);
    void'(model.control_insert(target, model.bank_active));
    check(model.operation_result[1:0] == 2'b01 && model.operation_result[15:2] == '0,
          $sformatf("insert of a new key: CTX_RESULT %08h", model.operation_result));
    check(model.control_readout(ctx_id_t'(model.operation_result[30:16]), found, state) &&
          found[SOURCE_LOW+:32] == target[SOURCE_LOW+:32] && found[KEY_VALID] &&
          state_incarnation(state) != '0 && (state & ~(state_word_t'(4'hF) << 336)) == '0,
          "the new key is not where CTX_RESULT says, or its state is not none with a tag");
  endfunction

  // every way's hash against the independent vectors, and buckets of key words
  function automatic void check_way_hash();
    int descriptor;
    string line;
    string kind;
    int images;
    int keys;
    descriptor = $fopen({case_folder, "/model_way_hash.txt"}, "r");
    check(descriptor != 0, "cannot read model_way_hash.txt");
    if (descriptor == 0) return;
    images = 0;
    keys = 0;
    while ($fgets(line, descriptor) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "image") begin
        byte unsigned message[$];
        int way;
        int unsigned expected;
        string hex;
        void'($sscanf(line, "%s %d %h %s", kind, way, expected, hex));
        for (int i = 0; i + 1 < hex.len(); i += 2)
          message.push_back(8'(hex_digit(hex[i]) * 16 + hex_digit(hex[i+1])));
        check(reflected_crc32(WAY_POLYNOMIAL[way], message) == expected,
              $sformatf("way %0d hash of %s is %08h, expected %08h", way, hex,
                        reflected_crc32(WAY_POLYNOMIAL[way], message), expected));
        if (way == 0) check(zlib_crc32(message) == expected, "way 0 differs from zlib crc32");
        images++;
      end else if (kind == "key") begin
        key_word_t key;
        int unsigned word[20];
        void'($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                      kind, word[0], word[1], word[2], word[3], word[4], word[5], word[6],
                      word[7], word[8], word[9], word[10], word[11], word[12], word[13],
                      word[14], word[15], word[16], word[17], word[18], word[19]));
        for (int w = 0; w < int'(CTX_KEY_WORDS); w++) key[32*w+:32] = word[w];
        for (int w = 0; w < int'(WAYS); w++)
          check(way_hash(key, w) == word[16+w] &&
                bucket_of(key, w) == (word[16+w] & (BUCKETS - 1)),
                $sformatf("way %0d hash of key %0d is %08h, expected %08h", w, keys,
                          way_hash(key, w), word[16+w]));
        keys++;
      end
    end
    $fclose(descriptor);
    $display("INFO way hashes: %0d images and %0d key words checked", images, keys);
    check(images >= 20 && keys >= 8, $sformatf("model_way_hash.txt held %0d images and %0d keys",
                                               images, keys));
  endfunction

  function automatic pmap_frame carry(byte unsigned data[], string name, int index);
    pmap_frame frame;
    frame = new(1, CARRIER_DECOMPRESS, 1'b1, 0, data, name, index);
    return frame;
  endfunction

  // the frames of one flow of long frames in model_flows, counting flows from their first frame
  function automatic void long_flow(ref pmap_frame flow[$], input int rank = 0);
    pmap_frame frames[$];
    bit seen[string];
    string wanted;
    flow.delete();
    wanted = "";
    void'(read_case(case_folder, "model_flows", frames));
    foreach (frames[i]) begin
      string name;
      if (frames[i].data.size() <= int'(WINDOW_BYTES)) continue;
      name = flow_of(frames[i]);
      if (!seen.exists(name)) begin
        seen[name] = 1'b1;
        if (seen.size() == rank + 1) wanted = name;
      end
      if (name == wanted) flow.push_back(frames[i]);
    end
  endfunction

  // decompressor outcomes other than a pass, on the long IPv4 voice flow (CRC-8 formats)
  function automatic void decompressor_drops();
    pmap_frame flow[$];
    pmap_frame carried;
    pmap_expect compressed[$];
    pmap_expect outcome;
    byte unsigned data[];
    int good;
    loss_window = 4;
    model = new();
    program_tables();
    long_flow(flow);
    check(flow.size() >= 12, "model_flows holds too few long frames");
    if (flow.size() < 12) return;
    foreach (flow[i]) begin
      compressed.push_back(model.predict(flow[i], model.bank_active));
      if (i < 6) begin
        carried = new(1, CARRIER_DECOMPRESS, 1'b1, 0, compressed[i].data, "carried", i);
        outcome = model.predict(carried, model.bank_active);
        check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == flow[i].data,
              $sformatf("long frame %0d: %s", i, outcome.describe()));
      end
    end
    check(compressed[6].data[2][7:6] == 2'(PACKET_COMPRESSED) &&
          compressed[6].data[2][3:0] == 4'd6, $sformatf("long frame 6 is %s, expected format 6",
                                                        compressed[6].note));

    // a CID without a context, an unused packet type and a plain IP packet
    data = compressed[6].data;
    data[1] ^= 8'h55;
    outcome = model.predict(carry(data, "cid", 0), model.bank_active);
    check(outcome.drop && outcome.meta.reason == REASON_DROP_NO_CTX, {"unknown CID: ",
                                                                     outcome.describe()});
    data = compressed[6].data;
    data[2][7:6] = 2'd3;
    outcome = model.predict(carry(data, "type", 0), model.bank_active);
    check(outcome.drop && outcome.meta.reason == REASON_DROP_FORMAT, {"packet type 3: ",
                                                                     outcome.describe()});
    outcome = model.predict(carry(flow[6].data, "plain", 0), model.bank_active);
    check(!outcome.drop && outcome.meta.reason == REASON_PASS_PROFILE &&
          outcome.data == flow[6].data, {"plain IP packet: ", outcome.describe()});

    // CRC bits 42 to 47 of the field sit in byte 8; three failures reach the failure limit
    good = 0;
    for (int i = 6; i < 9; i++) begin
      data = compressed[i].data;
      data[8] ^= 8'h3F;
      outcome = model.predict(carry(data, "crc", i), model.bank_active);
      check(outcome.drop && outcome.meta.reason == REASON_DROP_CRC, {"corrupt CRC: ",
                                                                    outcome.describe()});
    end
    outcome = model.predict(carry(compressed[9].data, "late", 9), model.bank_active);
    check(outcome.drop && outcome.meta.reason == REASON_DROP_CTX_STATE,
          {"compressed packet after the failure limit: ", outcome.describe()});
    for (int i = 10; i < flow.size(); i++) begin
      if (compressed[i].data[2][7:6] == 2'(PACKET_COMPRESSED)) continue;
      outcome = model.predict(carry(compressed[i].data, "again", i), model.bank_active);
      check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == flow[i].data,
            {"IR or IR-DYN after the failure limit: ", outcome.describe()});
      good++;
      break;
    end
    check(good == 1, "no IR or IR-DYN followed the failures");
  endfunction

  // a frame of the long IPv4 voice flow with another TOS and, if asked, no UDP checksum
  function automatic pmap_frame changed(pmap_frame source, bit no_checksum, string name);
    pmap_frame frame;
    byte unsigned data[];
    byte unsigned header[$];
    bit [15:0] sum;
    data = source.data;
    data[1] ^= 8'h20;
    data[10] = 8'h00;
    data[11] = 8'h00;
    for (int i = 0; i < 20; i++) header.push_back(data[i]);
    sum = ipv4_checksum(header);
    data[10] = sum[15:8];
    data[11] = sum[7:0];
    if (no_checksum) begin
      data[26] = 8'h00;
      data[27] = 8'h00;
    end
    frame = new(source.port, source.carrier, source.direction, 0, data, name, source.case_index);
    return frame;
  endfunction

  // The UDP checksum flag is a static field of the decompression key word. An IR-DYN whose flag
  // differs from it is dropped, and a compressor that sees the flag change sends IRs.
  function automatic void checksum_flag();
    pmap_frame flow[$];
    pmap_frame variant;
    pmap_expect compressed;
    pmap_expect outcome;
    byte unsigned data[];
    byte unsigned shortened[];
    int index;
    loss_window = 4;
    model = new();
    program_tables();
    long_flow(flow);
    check(flow.size() >= 8 && {flow[0].data[26], flow[0].data[27]} != 16'h0,
          "model_flows holds too few long frames with a UDP checksum");
    if (flow.size() < 8) return;
    for (int i = 0; i < 6; i++) begin
      compressed = model.predict(flow[i], model.bank_active);
      outcome = model.predict(carry(compressed.data, "flag", i), model.bank_active);
      check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == flow[i].data,
            $sformatf("long frame %0d: %s", i, outcome.describe()));
    end
    index = int'(outcome.meta.ctx_id);
    check(model.key_table[index][KEY_CHECKSUM], "key word without the UDP checksum flag");

    // an IR-DYN without the flag is refused, the one sent is taken
    compressed = model.predict(changed(flow[6], 1'b0, "tos"), model.bank_active);
    check(compressed.data[2][7:6] == 2'(PACKET_IR_DYN), {"TOS change: ", compressed.note});
    data = compressed.data;
    shortened = new[data.size() - 2];
    foreach (shortened[i]) shortened[i] = i < 24 ? data[i] : data[i+2];
    shortened[3][4] = 1'b0;
    outcome = model.predict(carry(shortened, "flag", 6), model.bank_active);
    check(outcome.drop && outcome.meta.reason == REASON_DROP_CTX_STATE,
          {"IR-DYN whose flag differs from the key word: ", outcome.describe()});
    outcome = model.predict(carry(data, "flag", 6), model.bank_active);
    check(outcome.meta.mode == MODE_DECOMPRESS && outcome.meta.crc_outcome == CRC_PASS,
          {"IR-DYN with the key word's flag: ", outcome.describe()});

    // the flag goes, so IRs follow and rewrite the key word
    variant = changed(flow[7], 1'b1, "none");
    compressed = model.predict(variant, model.bank_active);
    check(compressed.data[2][7:6] == 2'(PACKET_IR), {"UDP checksum flag change: ",
                                                      compressed.note});
    outcome = model.predict(carry(compressed.data, "flag", 7), model.bank_active);
    check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == variant.data &&
          !model.key_table[index][KEY_CHECKSUM],
          {"IR after the flag change: ", outcome.describe()});
  endfunction

  typedef enum int {
    LIMIT_WITHIN,
    LIMIT_AT,
    LIMIT_OVER
  } limit_e;

  localparam int ORDER_LEAD = 6;
  localparam int ORDER_FRAMES = 30;
  localparam int PACKET_LIMIT = 1500;

  function automatic void decompress_limit(int max_packet);
    logic [AXIL_ADDR_W-1:0] address;
    address = REG_PROFILE_BASE + AXIL_ADDR_W'(PROFILE_DECOMPRESS * PROFILE_STRIDE + 12);
    void'(model.write_register(address, 32'(120) | (32'(max_packet) << 16)));
    model.commit_request();
    model.commit_flip();
    model.commit_done();
  endfunction

  // compress, then decompress the frame as sent
  function automatic pmap_expect deliver(pmap_frame frame, output pmap_expect compressed);
    pmap_expect outcome;
    compressed = model.predict(frame, model.bank_active);
    outcome = model.predict(carry(compressed.data, frame.case_name, frame.case_index),
                            model.bank_active);
    model.count_release(outcome);
    return outcome;
  endfunction

  // A compressed header whose UDP checksum runs past the frame end is malformed even when its
  // length also fails, on a context with and one without the checksum. Each probe is followed by
  // the next packet of the flow, which must decode as if a dropped probe never came.
  function automatic void check_order();
    pmap_frame flow[$];
    pmap_frame source[$];
    int probes;
    loss_window = 4;
    model = new();
    program_tables();
    long_flow(flow, 1);
    check(flow.size() >= 2 * ORDER_FRAMES,
          $sformatf("the second long flow of model_flows holds %0d frames", flow.size()));
    if (flow.size() < 2 * ORDER_FRAMES) return;
    probes = 0;

    for (int checksum = 1; checksum >= 0; checksum--) begin
      int index;
      int next;
      pmap_expect compressed;
      pmap_expect outcome;
      source.delete();
      for (int i = 0; i < ORDER_FRAMES; i++)
        source.push_back(checksum != 0 ? flow[i] : changed(flow[ORDER_FRAMES+i], 1'b1, "clear"));

      // context from the first frames
      for (next = 0; next < ORDER_LEAD; next++) begin
        outcome = deliver(source[next], compressed);
        check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == source[next].data,
              $sformatf("order lead %0d, checksum %0d: %s", next, checksum, outcome.describe()));
      end
      index = int'(outcome.meta.ctx_id);
      check(model.key_table[index][KEY_CHECKSUM] == 1'(checksum),
            $sformatf("key word of context %0d has UDP checksum flag %0b", index,
                      model.key_table[index][KEY_CHECKSUM]));

      for (int cut = 0; cut < 2; cut++)
        for (int limit = LIMIT_WITHIN; limit <= LIMIT_OVER; limit++) begin
          format_t format;
          key_word_t key_before;
          state_word_t state_before;
          logic [31:0] format_count;
          logic [31:0] length_count;
          logic [31:0] decompressed_count;
          byte unsigned data[];
          reason_e reason;
          limit_e bound;
          bit drop;
          int length;
          string label;

          // the next compressed frame of the flow
          compressed = model.predict(source[next], model.bank_active);
          while (compressed.data[2][7:6] != 2'(PACKET_COMPRESSED) && next + 2 < source.size()) begin
            outcome = model.predict(carry(compressed.data, "order", next), model.bank_active);
            model.count_release(outcome);
            next++;
            compressed = model.predict(source[next], model.bank_active);
          end
          format = model.format_of(model.bank_active, int'(compressed.data[2][3:0]));
          bound = limit_e'(limit);
          label = $sformatf("checksum %0d, %s, length %s", checksum,
                            cut != 0 ? "cut inside the checksum" : "whole", bound.name());
          if (compressed.data[2][7:6] != 2'(PACKET_COMPRESSED) || !format.carries_length) begin
            check(1'b0, {label, ": no compressed frame with a length field left, ",
                         compressed.note});
            return;
          end

          length = int'({source[next].data[2], source[next].data[3]});
          decompress_limit(limit == LIMIT_WITHIN ? length + 1 : limit == LIMIT_AT ? length :
                           length - 1);
          // a cut frame keeps the length field and one byte behind it
          data = compressed.data;
          if (cut != 0) data = new[COMMON_BYTES + (format_bits(format) + 7) / 8 + 3] (data);

          key_before = model.key_table[index];
          state_before = model.state_table[index];
          format_count = model.port_counter[1][CNT_DROP_FORMAT];
          length_count = model.port_counter[1][CNT_DROP_LENGTH];
          decompressed_count = model.port_counter[1][CNT_TX_DECOMPRESS];
          outcome = model.predict(carry(data, "order", next), model.bank_active);
          model.count_release(outcome);
          probes++;

          // the order of the checks in the specification
          drop = (checksum != 0 && cut != 0) || limit == LIMIT_OVER;
          reason = checksum != 0 && cut != 0 ? REASON_DROP_FORMAT :
              limit == LIMIT_OVER ? REASON_DROP_LENGTH : REASON_NONE;
          check(outcome.supported && outcome.drop == drop && outcome.meta.reason == reason &&
                (drop || outcome.meta.mode == MODE_DECOMPRESS),
                {label, ": ", outcome.describe()});
          format_count += 32'(reason == REASON_DROP_FORMAT);
          length_count += 32'(reason == REASON_DROP_LENGTH);
          decompressed_count += 32'(!drop);
          check(model.port_counter[1][CNT_DROP_FORMAT] == format_count &&
                model.port_counter[1][CNT_DROP_LENGTH] == length_count &&
                model.port_counter[1][CNT_TX_DECOMPRESS] == decompressed_count,
                $sformatf("%s: %0d format drops, %0d length drops, %0d decompressed, expected %s",
                          label, model.port_counter[1][CNT_DROP_FORMAT],
                          model.port_counter[1][CNT_DROP_LENGTH],
                          model.port_counter[1][CNT_TX_DECOMPRESS],
                          $sformatf("%0d, %0d and %0d", format_count, length_count,
                                    decompressed_count)));
          if (drop)
            check(model.key_table[index] == key_before && model.state_table[index] == state_before,
                  {label, ": the dropped probe wrote its context"});
          decompress_limit(PACKET_LIMIT);
          next++;
          if (next >= source.size()) begin
            check(1'b0, {label, ": no frame left to follow the probe"});
            return;
          end

          // the next frame against the context the probe left
          outcome = deliver(source[next], compressed);
          check(outcome.meta.mode == MODE_DECOMPRESS && outcome.data == source[next].data,
                {label, ", next frame: ", outcome.describe()});
          next++;
        end
    end
    $display("INFO check order: %0d probes, port 1 format drops %0d, length drops %0d", probes,
             model.port_counter[1][CNT_DROP_FORMAT], model.port_counter[1][CNT_DROP_LENGTH]);
    check(probes == 12, $sformatf("%0d of 12 order probes sent", probes));
  endfunction

  // an IR that would need a beat more than a carrier without growth reserves
  function automatic void growth();
    pmap_frame frames[$];
    pmap_frame long_frame;
    pmap_frame short_frame;
    pmap_expect outcome;
    loss_window = 4;
    model = new();
    program_tables();
    void'(model.write_register(REG_CARRIER_BASE + AXIL_ADDR_W'(4 * CARRIER_COMPRESS),
                               carrier_word(MODE_COMPRESS, 0, 0)));
    model.commit_request();
    model.commit_flip();
    model.commit_done();
    void'(read_case(case_folder, "model_flows", frames));
    foreach (frames[i]) begin
      if (frames[i].data[9] != 8'd17 || {frames[i].data[22], frames[i].data[23]} != 16'd9000)
        continue;
      if (long_frame == null && frames[i].data.size() > 112 && frames[i].data.size() <= 128)
        long_frame = frames[i];
      if (short_frame == null && frames[i].data.size() <= 112) short_frame = frames[i];
    end
    check(long_frame != null && short_frame != null, "no UDP frames of the sizes wanted");
    if (long_frame == null || short_frame == null) return;

    outcome = model.predict(long_frame, model.bank_active);
    check(outcome.learned && outcome.meta.mode == MODE_PASS &&
          outcome.meta.reason == REASON_PASS_GROWTH && outcome.meta.ctx_valid &&
          outcome.data == long_frame.data, {"IR past the reservation: ", outcome.describe()});
    outcome = model.predict(short_frame, model.bank_active);
    check(!outcome.learned && outcome.meta.mode == MODE_COMPRESS &&
          outcome.data[2][7:6] == 2'(PACKET_IR) && {outcome.data[4], outcome.data[5]} == 16'h1,
          {"IR after a learning packet passed for growth: ", outcome.describe()});
  endfunction

  function automatic fb_element_t element_for(int id, fb_kind_e kind, fb_mode_e mode);
    fb_element_t element;
    element = '0;
    element.cid = ctx_id_t'(id);
    element.kind = kind;
    element.mode = mode;
    element.sn = 16'(id * 7);
    element.incarnation = 4'h8;
    if (model.index_of(ctx_id_t'(id)) >= 0)
      element.incarnation = model.compressor_of(ctx_id_t'(id)).incarnation ^ 4'h8;
    element.carrier = 8'(CARRIER_COMPRESS);
    return element;
  endfunction

  function automatic bit counters_are(int expected[GLOBAL_COUNTERS]);
    foreach (expected[i]) if (int'(model.global_counter[i]) != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string counters_text();
    string text;
    text = "";
    for (int i = int'(GCNT_FB_RX_ACK); i <= int'(GCNT_MODE_CHANGES); i++)
      text = {text, $sformatf(" %0d", model.global_counter[i])};
    return text;
  endfunction

  // Feedback elements against a compression entry, a decompression entry, empty and unnamed
  // locations and an entry around its timing-out visit. Every element carries a stale tag, so the
  // same frames run through a second model without elements, and every outcome and the whole
  // context table must agree.
  function automatic void feedback_rules();
    pmap_context_model plain;
    pmap_frame frames[$];
    pmap_expect compressed;
    pmap_expect restored;
    pmap_expect twin;
    key_word_t key;
    state_word_t state;
    fb_element_t element;
    feedback_decision_e decision;
    int expected[GLOBAL_COUNTERS];
    int live_index;
    int decomp_index;
    int empty_index;
    int low;
    longint visit;
    bit same;

    model = new();
    program_tables();
    plain = model;
    model = new();
    program_tables();
    void'(read_case(case_folder, "model_flows", frames));
    check(frames.size() > 40, "model_flows holds too few frames");
    if (frames.size() <= 40) return;
    foreach (expected[i]) expected[i] = 0;
    expected[GCNT_COMMITS] = 1;

    // a compression entry and the decompression entry of its far end
    compressed = model.predict(frames[0], model.bank_active);
    restored = model.predict(carry(compressed.data, "model_flows", 0), model.bank_active);
    twin = plain.predict(frames[0], plain.bank_active);
    void'(plain.predict(carry(twin.data, "model_flows", 0), plain.bank_active));
    check(compressed.learned && compressed.meta.ctx_valid && restored.meta.ctx_valid &&
          restored.meta.mode == MODE_DECOMPRESS, {"no entries to address: ", compressed.describe(),
                                                   "; ", restored.describe()});
    live_index = int'(compressed.meta.ctx_id);
    decomp_index = restored.meta.ctx_id[CTX_ID_W-1] ?
        int'(TABLE_LOCATIONS) + int'(restored.meta.ctx_id[CTX_ID_W-2:0]) :
        int'(restored.meta.ctx_id);
    empty_index = 0;
    while (model.key_table[empty_index][KEY_VALID]) empty_index++;

    // acceptance by kind, and reserved codes discarded there
    check(model.feedback_accept(element_for(live_index, FB_ACK, FB_MODE_O)) &&
          model.feedback_accept(element_for(live_index, FB_NACK, FB_MODE_R)) &&
          model.feedback_accept(element_for(live_index, FB_STATIC_NACK, FB_MODE_U)),
          "an element of a defined kind and mode was not accepted into the FIFO");
    check(!model.feedback_accept(element_for(live_index, FB_KIND_RESERVED, FB_MODE_O)) &&
          !model.feedback_accept(element_for(live_index, FB_ACK, FB_MODE_RESERVED)) &&
          !model.feedback_accept(element_for(live_index, FB_KIND_RESERVED, FB_MODE_RESERVED)),
          "an element with a reserved kind or mode entered the FIFO");
    expected[GCNT_FB_RX_ACK] = 1;
    expected[GCNT_FB_RX_NACK] = 1;
    expected[GCNT_FB_RX_STATIC_NACK] = 1;
    expected[GCNT_FB_IGNORE_RESERVED] = 3;
    check(counters_are(expected), {"counts after acceptance:", counters_text()});

    // decisions, by location
    check(model.feedback_element(element_for(live_index, FB_ACK, FB_MODE_O), 0, 0) ==
          FEEDBACK_APPLIED, "an element for a live compression entry was not applied");
    check(model.feedback_element(element_for(decomp_index < int'(TABLE_LOCATIONS) ? decomp_index :
                                             (1 << (CTX_ID_W - 1)) |
                                             (decomp_index - int'(TABLE_LOCATIONS)),
                                             FB_NACK, FB_MODE_R), 0, 0) == FEEDBACK_NOT_COMP,
          "an element for a decompression entry was not ignored as not compression");
    check(model.feedback_element(element_for(empty_index, FB_ACK, FB_MODE_U), 0, 0) ==
          FEEDBACK_NO_CTX, "an element for an empty location was not ignored as no context");
    element = element_for(live_index, FB_ACK, FB_MODE_O);
    element.cid_high = 1'b1;
    check(model.feedback_element(element, 0, 0) == FEEDBACK_NO_CTX,
          "an element with cid_high set was applied");
    element = element_for((1 << (CTX_ID_W - 1)) | int'(STASH_DEPTH), FB_STATIC_NACK, FB_MODE_O);
    check(model.feedback_element(element, 0, 0) == FEEDBACK_NO_CTX,
          "an element for a stash index past the stash was applied");
    element = element_for(live_index, FB_ACK, FB_MODE_O);
    element.reserved = '1;
    element.carrier = 8'hFF;
    check(model.feedback_element(element, 0, 0) == FEEDBACK_APPLIED,
          "the reserved bits or the carrier of an element changed its decision");
    expected[GCNT_FB_IGNORE_NO_CTX] = 3;
    expected[GCNT_FB_IGNORE_NOT_COMP] = 1;
    expected[GCNT_FB_IGNORE_STALE] = 2;
    check(counters_are(expected) && model.feedback_applied == 2,
          $sformatf("counts after the decisions:%s, applied %0d", counters_text(),
                    model.feedback_applied));

    // packets after the elements leave as they would have without them
    same = 1'b1;
    for (int i = 1; i < 40; i++) begin
      compressed = model.predict(frames[i], model.bank_active);
      twin = plain.predict(frames[i], plain.bank_active);
      if (!compressed.same_outcome(twin)) same = 1'b0;
      void'(model.feedback_element(element_for(int'(compressed.meta.ctx_id), FB_ACK, FB_MODE_R),
                                   0, 0));
    end
    check(same, "a packet after feedback elements left differently than without them");
    foreach (model.key_table[i])
      if (model.key_table[i] != plain.key_table[i] || model.state_table[i] != plain.state_table[i])
        same = 1'b0;
    check(same, "feedback elements changed the key or state table");

    // around the timing-out visit of the live entry
    model.sweep_to(longint'(TABLE_LOCATIONS) + 5);
    key = model.key_table[live_index];
    visit = longint'(key[KEY_EXPIRY+:EPOCH_BITS]) * longint'(TABLE_LOCATIONS) +
        longint'(live_index);
    element = element_for(live_index, FB_NACK, FB_MODE_O);
    check(model.feedback_decision(element, visit) == FEEDBACK_APPLIED &&
          model.feedback_decision(element, visit + 1) == FEEDBACK_NO_CTX,
          $sformatf("element decisions at and after the timing-out visit %0d", visit));
    model.sweep_to(visit + 100);
    check(model.feedback_decision(element, visit) == FEEDBACK_APPLIED,
          "an element before the visit was judged on the word the sweep cleared afterwards");
    low = int'(model.global_counter[GCNT_FB_IGNORE_NO_CTX]);
    decision = model.feedback_element(element, visit - 3, visit + 3);
    check(decision == FEEDBACK_APPLIED && !model.read_register(REG_GLOBAL_COUNTER_BASE +
                               AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX)).known &&
          model.feedback_read_ok(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX),
                                 32'(low)) &&
          model.feedback_read_ok(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX),
                                 32'(low + 1)) &&
          !model.feedback_read_ok(REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX),
                                  32'(low + 2)), "open decision across the timing-out visit");

    // U-mode flows send nothing, and every applied element was stale
    for (int i = int'(GCNT_FB_TX_ACK); i <= int'(GCNT_MODE_CHANGES); i++)
      check(model.global_counter[i] == 0, $sformatf("global counter %0d moved", i));
    check(int'(model.global_counter[GCNT_FB_IGNORE_STALE]) == model.feedback_applied &&
          !model.irq_status[IRQ_FB_DROP_BIT] && model.feedback_output_held() == 0,
          $sformatf("stale count %0d for %0d applied elements, or IRQ_FB_DROP moved",
                    model.global_counter[GCNT_FB_IGNORE_STALE], model.feedback_applied));

    // reset forgets every count and open decision
    model.reset();
    check(model.feedback_open_low.size() == 0 && model.feedback_applied == 0 &&
          model.global_counter[GCNT_FB_RX_ACK] == 0 &&
          model.global_counter[GCNT_FB_IGNORE_NO_CTX] == 0, "feedback state after reset");
  endfunction

  `include "tb_model_modes.svh"

  initial begin
    if (!$value$plusargs("cases=%s", case_folder)) case_folder = "dv/tests/cases";
    errors = 0;
    checks = 0;
    loss_window = 4;
    model = new();
    program_tables();
    check_crc();
    check_way_hash();
    round_trip(LOSS_PERIODIC, 4, 1);
    round_trip(LOSS_BURSTS, 16, 2);
    round_trip(LOSS_WRAP, 4, 3);
    misfits();
    timeouts_and_operations();
    decompressor_drops();
    checksum_flag();
    check_order();
    growth();
    feedback_rules();
    modes_rules();
    if (errors == 0 && checks > 0) $display("PASS model_roundtrip: %0d checks", checks);
    else $display("FAIL model_roundtrip: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
