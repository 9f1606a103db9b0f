module pmap_regs_tb;
  import pmap_pkg::*;
  import pmap_ctrl_pkg::*;

  import "DPI-C" function int pmap_hdr_constant_count();
  import "DPI-C" function string pmap_hdr_constant_name(input int index);
  import "DPI-C" function longint pmap_hdr_constant_value(input int index);
  import "DPI-C" function int unsigned pmap_hdr_carrier(
    input int unsigned enable,
    input int unsigned mode,
    input int unsigned profile,
    input int unsigned parse_start,
    input int unsigned growth
  );
  import "DPI-C" function int unsigned pmap_hdr_parser_key(
    input int unsigned state,
    input int unsigned lookahead,
    input int unsigned valid
  );
  import "DPI-C" function int unsigned pmap_hdr_parser_action(
    input int unsigned layer,
    input int unsigned fixed_length,
    input int unsigned length_mode,
    input int unsigned length_offset,
    input int unsigned next_state,
    input int unsigned lookahead_offset,
    input int unsigned done
  );
  import "DPI-C" function int unsigned pmap_hdr_class_result(
    input int unsigned valid,
    input int unsigned mode,
    input int unsigned profile
  );
  import "DPI-C" function int unsigned pmap_hdr_meta(
    input int unsigned ctx_id,
    input int unsigned ctx_valid,
    input int unsigned format,
    input int unsigned crc_outcome,
    input int unsigned reason,
    input int unsigned mode,
    input int unsigned length_mismatch
  );
  import "DPI-C" function int unsigned pmap_hdr_meta_field(
    input int field,
    input int unsigned word
  );
  import "DPI-C" function int unsigned pmap_hdr_class_key_word(
    input int word,
    input int unsigned carrier,
    input int unsigned port,
    input int unsigned direction,
    input int unsigned ip_version6,
    input int unsigned protocol,
    input int unsigned src_port,
    input int unsigned dst_port,
    input int unsigned src_addr_low,
    input int unsigned dst_addr_low
  );
  import "DPI-C" function longint unsigned pmap_hdr_fb_element(
    input int unsigned cid,
    input int unsigned incarnation,
    input int unsigned kind,
    input int unsigned mode,
    input int unsigned sn,
    input int unsigned carrier
  );

  localparam int unsigned PACK_ROUNDS = 2000;

  longint expected[string];
  bit seen[string];
  int unsigned errors;
  int unsigned compared;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR %s", message);
  endfunction

  function automatic void expect_value(input string name, input longint value);
    if (expected.exists(name)) fail({"expectation listed twice: ", name});
    expected[name] = value;
  endfunction

  function automatic int lowest_bit(input logic [127:0] value);
    for (int position = 0; position < 128; position++) begin
      if (value[position]) return position;
    end
    return -1;
  endfunction

  // a word field given by its bits set to one in a zero word
  function automatic void expect_field(input string name, input logic [31:0] ones);
    expect_value({name, "_SHIFT"}, longint'(lowest_bit(128'(ones))));
    expect_value({name, "_MASK"}, longint'(ones));
  endfunction

  function automatic void expect_element_field(input string name, input fb_element_t ones);
    expect_value({name, "_SHIFT"}, longint'(lowest_bit(128'(ones))));
    expect_value({name, "_MASK"}, longint'(ones));
  endfunction

  function automatic void expect_key_field(input string name, input class_key_t ones);
    expect_value({name, "_LSB"}, longint'(lowest_bit(128'(ones))));
    expect_value({name, "_WIDTH"}, longint'($countones(ones)));
  endfunction

  // profile word 2 fields as the context engine decodes them, one bit of the entry at a time
  function automatic void expect_profile_feedback();
    logic [31:0] mode_ones;
    logic [31:0] interval_ones;
    int          mode_word;
    mode_ones = '0;
    interval_ones = '0;
    mode_word = -1;
    for (int position = 0; position < $bits(profile_raw_t); position++) begin
      profile_raw_t                raw;
      pmap_ctx_pkg::ctx_profile_t decoded;
      raw = '0;
      raw[position] = 1'b1;
      decoded = pmap_ctx_pkg::profile_fields(raw);
      if (decoded.mode != FB_MODE_U) begin
        mode_ones[position%32] = 1'b1;
        mode_word = position / 32;
      end
      if (decoded.ack_interval != '0) interval_ones[position%32] = 1'b1;
    end
    expect_value("PMAP_PROFILE_WORD_FEEDBACK", longint'(mode_word));
    expect_field("PMAP_PROFILE_MODE", mode_ones);
    expect_field("PMAP_PROFILE_ACK_INTERVAL", interval_ones);
  endfunction

  function automatic bit reserved_name(input string name);
    for (int start = 0; start + 8 <= name.len(); start++) begin
      if (name.substr(start, start + 7) == "RESERVED") return 1'b1;
    end
    return 1'b0;
  endfunction

  `define PMAP_EXPECT_ENUM(enum_type) \
  begin \
    enum_type item; \
    item = item.first(); \
    forever begin \
      if (!reserved_name(item.name())) expect_value({"PMAP_", item.name()}, longint'(item)); \
      if (item == item.last()) break; \
      item = item.next(); \
    end \
  end

  // the package side, from constants, enums and struct layouts
  task automatic build_expectations();
    carrier_entry_t carrier;
    parser_entry_t parser;
    class_entry_t class_entry;
    class_key_t key;
    class_result_t result;
    meta_t meta;
    axis_user_out_t user;
    fb_element_t element;

    expect_value("PMAP_REG_ID", longint'(REG_ID));
    expect_value("PMAP_REG_VERSION", longint'(REG_VERSION));
    expect_value("PMAP_ID_VALUE", longint'(ID_VALUE));
    expect_value("PMAP_VERSION_VALUE", longint'(VERSION_VALUE));
    expect_value("PMAP_REG_CTRL", longint'(REG_CTRL));
    expect_value("PMAP_REG_STATUS", longint'(REG_STATUS));
    expect_value("PMAP_REG_COMMIT", longint'(REG_COMMIT));
    expect_value("PMAP_REG_IRQ_STATUS", longint'(REG_IRQ_STATUS));
    expect_value("PMAP_REG_IRQ_ENABLE", longint'(REG_IRQ_ENABLE));
    expect_value("PMAP_REG_EPOCH", longint'(REG_EPOCH));
    expect_value("PMAP_REG_SWEEP", longint'(REG_SWEEP));

    expect_value("PMAP_STATUS_INIT_DONE", longint'(1) << STATUS_INIT_DONE_BIT);
    expect_value("PMAP_STATUS_ACTIVE_BANK", longint'(1) << STATUS_ACTIVE_BANK_BIT);
    expect_value("PMAP_STATUS_COMMIT_BUSY", longint'(1) << STATUS_COMMIT_BUSY_BIT);
    expect_value("PMAP_STATUS_SHADOW_LOCKED", longint'(1) << STATUS_SHADOW_LOCKED_BIT);
    expect_value("PMAP_STATUS_CTX_BUSY", longint'(1) << STATUS_CTX_BUSY_BIT);
    expect_value("PMAP_COMMIT_START", longint'(1) << COMMIT_START_BIT);
    expect_value("PMAP_IRQ_TIMEOUT", longint'(1) << IRQ_TIMEOUT_BIT);
    expect_value("PMAP_IRQ_CRC_FAIL", longint'(1) << IRQ_CRC_FAIL_BIT);
    expect_value("PMAP_IRQ_DROP", longint'(1) << IRQ_DROP_BIT);
    expect_value("PMAP_IRQ_COMMIT_DONE", longint'(1) << IRQ_COMMIT_DONE_BIT);
    expect_value("PMAP_IRQ_NO_ROOM", longint'(1) << IRQ_NO_ROOM_BIT);
    expect_value("PMAP_IRQ_LENGTH_MISMATCH", longint'(1) << IRQ_LENGTH_MISMATCH_BIT);
    expect_value("PMAP_IRQ_CTX_DONE", longint'(1) << IRQ_CTX_DONE_BIT);
    expect_value("PMAP_IRQ_FB_DROP", longint'(1) << IRQ_FB_DROP_BIT);
    expect_value("PMAP_IRQ_ALL", (longint'(1) << IRQ_BITS) - 1);
    expect_value("PMAP_EPOCH_MASK", (longint'(1) << EPOCH_W) - 1);

    // crc registers
    expect_value("PMAP_REG_CRC_BASE", longint'(REG_CRC_BASE));
    expect_value("PMAP_CRC_STRIDE", longint'(CRC_STRIDE));
    expect_value("PMAP_CRC_WIDTHS", longint'(CRC_WIDTHS));
    expect_value("PMAP_CRC_WORD_POLY", longint'(CRC_POLY_WORD));
    expect_value("PMAP_CRC_WORD_INIT", longint'(CRC_INIT_WORD));
    expect_value("PMAP_CRC_WORD_XOR_OUT", longint'(CRC_XOR_OUT_WORD));
    expect_value("PMAP_CRC_WORD_CONFIG", longint'(CRC_CONFIG_WORD));
    expect_value("PMAP_CRC_CONFIG_REFLECT_IN", longint'(1) << CRC_REFLECT_IN_BIT);
    expect_value("PMAP_CRC_CONFIG_REFLECT_OUT", longint'(1) << CRC_REFLECT_OUT_BIT);
    expect_value("PMAP_REG_CRC(3,2)", longint'(REG_CRC_BASE) + 3 * CRC_STRIDE + 2 * 4);

    // context operations
    expect_value("PMAP_REG_CTX_CMD", longint'(REG_CTX_CMD));
    expect_value("PMAP_REG_CTX_ID", longint'(REG_CTX_ID));
    expect_value("PMAP_REG_CTX_STATUS", longint'(REG_CTX_STATUS));
    expect_value("PMAP_REG_CTX_RESULT", longint'(REG_CTX_RESULT));
    expect_value("PMAP_REG_CTX_KEY_BASE", longint'(REG_CTX_KEY_BASE));
    expect_value("PMAP_REG_CTX_STATE_BASE", longint'(REG_CTX_STATE_BASE));
    expect_value("PMAP_CTX_KEY_WORDS", longint'(CTX_KEY_WORDS));
    expect_value("PMAP_CTX_STATE_WORDS", longint'(CTX_STATE_WORDS));
    expect_value("PMAP_CTX_KEY_WORD_EXPIRY", longint'(pmap_lookup_pkg::KEY_EXPIRY_WORD));
    expect_value("PMAP_CTX_KEY_EXPIRY_SHIFT", 0);
    expect_value("PMAP_CTX_KEY_EXPIRY_MASK", (longint'(1) << EPOCH_W) - 1);
    expect_value("PMAP_REG_CTX_KEY(15)", longint'(REG_CTX_KEY_BASE) + 15 * 4);
    expect_value("PMAP_REG_CTX_STATE(9)", longint'(REG_CTX_STATE_BASE) + 9 * 4);
    expect_value("PMAP_CTX_OP_MASK", (longint'(1) << CTX_CMD_OP_W) - 1);
    expect_value("PMAP_CTX_OP_INSERT", longint'(CTX_OP_INSERT));
    expect_value("PMAP_CTX_OP_DELETE", longint'(CTX_OP_DELETE));
    expect_value("PMAP_CTX_OP_READOUT", longint'(CTX_OP_READOUT));
    expect_value("PMAP_CTX_ID_MASK", (longint'(1) << CTX_ID_W) - 1);
    expect_value("PMAP_CTX_STATUS_BUSY", longint'(1) << CTX_STATUS_BUSY_BIT);
    expect_value("PMAP_CTX_STATUS_DONE", longint'(1) << CTX_STATUS_DONE_BIT);
    expect_value("PMAP_CTX_STATUS_ERROR", longint'(1) << CTX_STATUS_ERROR_BIT);
    expect_value("PMAP_CTX_RESULT_PLACED", longint'(1) << CTX_RESULT_PLACED_BIT);
    expect_value("PMAP_CTX_RESULT_PRESENT", longint'(1) << CTX_RESULT_PRESENT_BIT);
    expect_value("PMAP_CTX_RESULT_ID_SHIFT", longint'(CTX_RESULT_ID_LSB));
    expect_value("PMAP_CTX_RESULT_ID_MASK", ((longint'(1) << CTX_ID_W) - 1) << CTX_RESULT_ID_LSB);

    // counters
    expect_value("PMAP_REG_PORT_COUNTER_BASE", longint'(REG_PORT_COUNTER_BASE));
    expect_value("PMAP_PORT_COUNTER_STRIDE", longint'(PORT_COUNTER_STRIDE));
    expect_value("PMAP_PORT_COUNTERS", longint'(PORT_COUNTERS));
    expect_value("PMAP_REG_PORT_COUNTER(1,20)",
                 longint'(REG_PORT_COUNTER_BASE) + PORT_COUNTER_STRIDE + 20 * 4);
    `PMAP_EXPECT_ENUM(port_counter_e)
    expect_value("PMAP_REG_GLOBAL_COUNTER_BASE", longint'(REG_GLOBAL_COUNTER_BASE));
    expect_value("PMAP_GLOBAL_COUNTERS", longint'(GLOBAL_COUNTERS));
    expect_value("PMAP_REG_GLOBAL_COUNTER(2)", longint'(REG_GLOBAL_COUNTER_BASE) + 2 * 4);
    `PMAP_EXPECT_ENUM(global_counter_e)
    // the enum macro skips names with RESERVED in them, and this counter is a real one
    expect_value("PMAP_GCNT_FB_IGNORE_RESERVED", longint'(GCNT_FB_IGNORE_RESERVED));

    // carrier table
    expect_value("PMAP_REG_CARRIER_BASE", longint'(REG_CARRIER_BASE));
    expect_value("PMAP_CARRIERS", longint'(CARRIERS));
    expect_value("PMAP_REG_CARRIER(255)", longint'(REG_CARRIER_BASE) + 255 * 4);
    carrier = '0;
    carrier.enable = '1;
    expect_field("PMAP_CARRIER_ENABLE", carrier);
    carrier = '0;
    carrier.mode = mode_e'('1);
    expect_field("PMAP_CARRIER_MODE", carrier);
    carrier = '0;
    carrier.profile = '1;
    expect_field("PMAP_CARRIER_PROFILE", carrier);
    carrier = '0;
    carrier.parse_start = '1;
    expect_field("PMAP_CARRIER_PARSE_START", carrier);
    carrier = '0;
    carrier.growth_bytes = '1;
    expect_field("PMAP_CARRIER_GROWTH", carrier);

    // parser tcam, word positions from the entry layout
    expect_value("PMAP_REG_PARSER_BASE", longint'(REG_PARSER_BASE));
    expect_value("PMAP_PARSER_STRIDE", longint'(PARSER_STRIDE));
    expect_value("PMAP_PARSER_ENTRIES", longint'(PARSER_ENTRIES));
    expect_value("PMAP_PARSER_ENTRY_WORDS", longint'(PARSER_ENTRY_WORDS));
    expect_value("PMAP_REG_PARSER(15,3)", longint'(REG_PARSER_BASE) + 15 * PARSER_STRIDE + 3 * 4);
    parser = '0;
    parser.key = '1;
    expect_value("PMAP_PARSER_WORD_KEY", longint'(lowest_bit(parser) / 32));
    parser = '0;
    parser.mask = '1;
    expect_value("PMAP_PARSER_WORD_MASK", longint'(lowest_bit(parser) / 32));
    parser = '0;
    parser.action = '1;
    expect_value("PMAP_PARSER_WORD_ACTION", longint'(lowest_bit(parser) / 32));
    parser = '0;
    parser.key.lookahead = '1;
    expect_field("PMAP_PARSER_KEY_LOOKAHEAD", parser[31:0]);
    parser = '0;
    parser.key.state = '1;
    expect_field("PMAP_PARSER_KEY_STATE", parser[31:0]);
    parser = '0;
    parser.valid = '1;
    expect_field("PMAP_PARSER_KEY_VALID", parser[31:0]);
    parser = '0;
    parser.action.layer = layer_e'('1);
    expect_field("PMAP_PARSER_ACTION_LAYER", parser[95:64]);
    parser = '0;
    parser.action.fixed_length = '1;
    expect_field("PMAP_PARSER_ACTION_FIXED_LENGTH", parser[95:64]);
    parser = '0;
    parser.action.length_mode = len_mode_e'('1);
    expect_field("PMAP_PARSER_ACTION_LENGTH_MODE", parser[95:64]);
    parser = '0;
    parser.action.length_offset = '1;
    expect_field("PMAP_PARSER_ACTION_LENGTH_OFFSET", parser[95:64]);
    parser = '0;
    parser.action.next_state = '1;
    expect_field("PMAP_PARSER_ACTION_NEXT_STATE", parser[95:64]);
    parser = '0;
    parser.action.lookahead_offset = '1;
    expect_field("PMAP_PARSER_ACTION_LOOKAHEAD_OFFSET", parser[95:64]);
    parser = '0;
    parser.action.done = '1;
    expect_field("PMAP_PARSER_ACTION_DONE", parser[95:64]);
    expect_value("PMAP_PARSER_STATE_DONE", longint'(PARSER_STATE_DONE));
    `PMAP_EXPECT_ENUM(layer_e)
    `PMAP_EXPECT_ENUM(len_mode_e)

    // the mask word uses the key word's layout
    parser = '0;
    parser.mask = '1;
    if (parser[63:32] != 32'(parser_key_t'('1))) fail("parser mask word differs from key word");

    // classifier tcam
    expect_value("PMAP_REG_CLASS_BASE", longint'(REG_CLASS_BASE));
    expect_value("PMAP_CLASS_STRIDE", longint'(CLASS_STRIDE));
    expect_value("PMAP_CLASS_ENTRIES", longint'(CLASS_ENTRIES));
    expect_value("PMAP_CLASS_ENTRY_WORDS", longint'(CLASS_ENTRY_WORDS));
    expect_value("PMAP_CLASS_KEY_WORDS", longint'(CLASS_KEY_WORDS));
    expect_value("PMAP_REG_CLASS(9,8)", longint'(REG_CLASS_BASE) + 9 * CLASS_STRIDE + 8 * 4);
    class_entry = '0;
    class_entry.key = '1;
    expect_value("PMAP_CLASS_WORD_KEY", longint'(lowest_bit(class_entry[127:0]) / 32));
    class_entry = '0;
    class_entry.mask = '1;
    expect_value("PMAP_CLASS_WORD_MASK", longint'(lowest_bit(class_entry[255:128]) / 32 + 4));
    class_entry = '0;
    class_entry.result = '1;
    expect_value("PMAP_CLASS_WORD_RESULT", longint'(lowest_bit(class_entry[383:256]) / 32 + 8));
    expect_value("PMAP_CLASS_KEY_BITS", longint'(CLASS_KEY_W));
    key = '0;
    key.carrier = '1;
    expect_key_field("PMAP_CLASS_KEY_CARRIER", key);
    key = '0;
    key.port = '1;
    expect_key_field("PMAP_CLASS_KEY_PORT", key);
    key = '0;
    key.direction = '1;
    expect_key_field("PMAP_CLASS_KEY_DIRECTION", key);
    key = '0;
    key.ip_version6 = '1;
    expect_key_field("PMAP_CLASS_KEY_IP_VERSION6", key);
    key = '0;
    key.protocol = '1;
    expect_key_field("PMAP_CLASS_KEY_PROTOCOL", key);
    key = '0;
    key.src_port = '1;
    expect_key_field("PMAP_CLASS_KEY_SRC_PORT", key);
    key = '0;
    key.dst_port = '1;
    expect_key_field("PMAP_CLASS_KEY_DST_PORT", key);
    key = '0;
    key.src_addr_low = '1;
    expect_key_field("PMAP_CLASS_KEY_SRC_ADDR_LOW", key);
    key = '0;
    key.dst_addr_low = '1;
    expect_key_field("PMAP_CLASS_KEY_DST_ADDR_LOW", key);
    result = '0;
    result.valid = '1;
    expect_field("PMAP_CLASS_RESULT_VALID", result);
    result = '0;
    result.mode = mode_e'('1);
    expect_field("PMAP_CLASS_RESULT_MODE", result);
    result = '0;
    result.profile = '1;
    expect_field("PMAP_CLASS_RESULT_PROFILE", result);

    // profile and format tables
    expect_value("PMAP_REG_PROFILE_BASE", longint'(REG_PROFILE_BASE));
    expect_value("PMAP_PROFILE_STRIDE", longint'(PROFILE_STRIDE));
    expect_value("PMAP_PROFILES", longint'(PROFILES));
    expect_value("PMAP_PROFILE_WORDS", longint'(PROFILE_WORDS));
    expect_value("PMAP_PROFILE_WORD_TIMEOUT", longint'(pmap_lookup_pkg::PROFILE_TIMEOUT_WORD));
    expect_value("PMAP_PROFILE_TIMEOUT_SHIFT", 0);
    expect_value("PMAP_PROFILE_TIMEOUT_MASK", (longint'(1) << pmap_lookup_pkg::TIMEOUT_W) - 1);
    expect_value("PMAP_REG_PROFILE(7,7)", longint'(REG_PROFILE_BASE) + 7 * PROFILE_STRIDE + 7 * 4);
    expect_profile_feedback();
    expect_value("PMAP_REG_FORMAT_BASE", longint'(REG_FORMAT_BASE));
    expect_value("PMAP_FORMAT_STRIDE", longint'(FORMAT_STRIDE));
    expect_value("PMAP_FORMATS", longint'(FORMATS));
    expect_value("PMAP_FORMAT_WORDS", longint'(FORMAT_WORDS));
    expect_value("PMAP_REG_FORMAT(15,3)", longint'(REG_FORMAT_BASE) + 15 * FORMAT_STRIDE + 3 * 4);

    // codes shared by tables and metadata
    `PMAP_EXPECT_ENUM(mode_e)
    `PMAP_EXPECT_ENUM(reason_e)
    `PMAP_EXPECT_ENUM(crc_outcome_e)

    // feedback element
    `PMAP_EXPECT_ENUM(fb_kind_e)
    `PMAP_EXPECT_ENUM(fb_mode_e)
    element = '0;
    element.cid = '1;
    expect_element_field("PMAP_FB_CID", element);
    element = '0;
    element.incarnation = '1;
    expect_element_field("PMAP_FB_INCARNATION", element);
    element = '0;
    element.kind = fb_kind_e'('1);
    expect_element_field("PMAP_FB_KIND", element);
    element = '0;
    element.mode = fb_mode_e'('1);
    expect_element_field("PMAP_FB_MODE", element);
    element = '0;
    element.sn = '1;
    expect_element_field("PMAP_FB_SN", element);
    element = '0;
    element.carrier = '1;
    expect_element_field("PMAP_FB_CARRIER", element);

    // egress metadata
    user = '0;
    user.meta = '1;
    expect_value("PMAP_TUSER_META_LSB", longint'(lowest_bit(128'(user))));
    meta = '0;
    meta.ctx_id = '1;
    expect_field("PMAP_META_CTX_ID", meta);
    meta = '0;
    meta.ctx_valid = '1;
    expect_field("PMAP_META_CTX_VALID", meta);
    meta = '0;
    meta.format = '1;
    expect_field("PMAP_META_FORMAT", meta);
    meta = '0;
    meta.crc_outcome = crc_outcome_e'('1);
    expect_field("PMAP_META_CRC_OUTCOME", meta);
    meta = '0;
    meta.reason = reason_e'('1);
    expect_field("PMAP_META_REASON", meta);
    meta = '0;
    meta.mode = mode_e'('1);
    expect_field("PMAP_META_MODE", meta);
    meta = '0;
    meta.length_mismatch = '1;
    expect_field("PMAP_META_LENGTH_MISMATCH", meta);
  endtask

  // every header value against the package, and every package value present in the header
  task automatic compare_constants();
    string  name;
    longint value;
    for (int index = 0; index < pmap_hdr_constant_count(); index++) begin
      name  = pmap_hdr_constant_name(index);
      value = pmap_hdr_constant_value(index);
      compared++;
      if (seen.exists(name)) fail({"header lists twice: ", name});
      seen[name] = 1'b1;
      if (!expected.exists(name)) begin
        fail({"header value without a package counterpart: ", name});
      end else if (expected[name] != value) begin
        fail($sformatf("%s: header 0x%0h, package 0x%0h", name, value, expected[name]));
      end
    end
    foreach (expected[missing]) begin
      if (!seen.exists(missing)) fail({"package value missing from the header: ", missing});
    end
  endtask

  // words packed with the header macros against the package structs
  task automatic compare_packing();
    carrier_entry_t carrier;
    parser_entry_t parser;
    class_entry_t class_entry;
    meta_t meta;
    fb_element_t element;
    int unsigned word;
    for (int round = 0; round < int'(PACK_ROUNDS); round++) begin
      carrier = carrier_entry_t'($urandom);
      carrier.reserved = '0;
      word = pmap_hdr_carrier(
          32'(carrier.enable),
          32'(carrier.mode),
          32'(carrier.profile),
          32'(carrier.parse_start),
          32'(carrier.growth_bytes)
      );
      if (word != 32'(carrier)) fail($sformatf("carrier word %h, package %h", word, carrier));

      parser = {$urandom, $urandom, $urandom, $urandom};
      parser.key_pad = '0;
      parser.mask_pad = '0;
      parser.action.reserved = '0;
      word =
          pmap_hdr_parser_key(32'(parser.key.state), 32'(parser.key.lookahead), 32'(parser.valid));
      if (word != parser[31:0])
        fail($sformatf("parser key word %h, package %h", word, parser[31:0]));
      word = pmap_hdr_parser_key(32'(parser.mask.state), 32'(parser.mask.lookahead), 0);
      if (word != parser[63:32])
        fail($sformatf("parser mask word %h, package %h", word, parser[63:32]));
      word = pmap_hdr_parser_action(
          32'(parser.action.layer),
          32'(parser.action.fixed_length),
          32'(parser.action.length_mode),
          32'(parser.action.length_offset),
          32'(parser.action.next_state),
          32'(parser.action.lookahead_offset),
          32'(parser.action.done)
      );
      if (word != parser[95:64])
        fail($sformatf("parser action word %h, package %h", word, parser[95:64]));

      for (int part = 0; part < CLASS_ENTRY_WORDS; part++) class_entry[32*part+:32] = $urandom;
      class_entry.key[127:CLASS_KEY_W] = '0;
      class_entry.result[31:6] = '0;
      for (int part = 0; part < CLASS_KEY_WORDS; part++) begin
        class_key_t key;
        key = class_entry.key[CLASS_KEY_W-1:0];
        word = pmap_hdr_class_key_word(
            part,
            32'(key.carrier),
            32'(key.port),
            32'(key.direction),
            32'(key.ip_version6),
            32'(key.protocol),
            32'(key.src_port),
            32'(key.dst_port),
            32'(key.src_addr_low),
            32'(key.dst_addr_low)
        );
        if (word != class_entry.key[32*part+:32]) begin
          fail($sformatf(
               "classifier key word %0d %h, package %h", part, word, class_entry.key[32*part+:32]));
        end
      end
      begin
        class_result_t result;
        result = class_entry.result;
        word   = pmap_hdr_class_result(32'(result.valid), 32'(result.mode), 32'(result.profile));
        if (word != 32'(result)) fail($sformatf("classifier result %h, package %h", word, result));
      end

      meta = meta_t'($urandom);
      meta.reserved = '0;
      word = pmap_hdr_meta(
          32'(meta.ctx_id),
          32'(meta.ctx_valid),
          32'(meta.format),
          32'(meta.crc_outcome),
          32'(meta.reason),
          32'(meta.mode),
          32'(meta.length_mismatch)
      );
      if (word != 32'(meta)) fail($sformatf("metadata word %h, package %h", word, meta));
      if (pmap_hdr_meta_field(
              0, 32'(meta)
          ) != 32'(meta.ctx_id) || pmap_hdr_meta_field(
              1, 32'(meta)
          ) != 32'(meta.ctx_valid) || pmap_hdr_meta_field(
              2, 32'(meta)
          ) != 32'(meta.format) || pmap_hdr_meta_field(
              3, 32'(meta)
          ) != 32'(meta.crc_outcome) || pmap_hdr_meta_field(
              4, 32'(meta)
          ) != 32'(meta.reason) || pmap_hdr_meta_field(
              5, 32'(meta)
          ) != 32'(meta.mode) || pmap_hdr_meta_field(
              6, 32'(meta)
          ) != 32'(meta.length_mismatch)) begin
        fail($sformatf("metadata fields of %h read back wrong", meta));
      end

      element = fb_element_t'({$urandom, $urandom});
      element.reserved = '0;
      element.cid_high = 1'b0;
      if (pmap_hdr_fb_element(
              32'(element.cid),
              32'(element.incarnation),
              32'(element.kind),
              32'(element.mode),
              32'(element.sn),
              32'(element.carrier)
          ) != 64'(element)) begin
        fail($sformatf("feedback element %h packed wrong by the header", element));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors   = 0;
    compared = 0;
    build_expectations();
    compare_constants();
    compare_packing();
    if (compared < expected.size()) fail("fewer header values than package values");
    if (errors == 0) begin
      $display("PASS pmap_regs seed %0d values %0d packings %0d", seed, compared, PACK_ROUNDS);
    end else begin
      $display("FAIL pmap_regs seed %0d errors %0d", seed, errors);
    end
    $finish;
  end

endmodule
