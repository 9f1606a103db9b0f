// reference functions take whole key words and read single fields
/* verilator lint_off UNUSEDSIGNAL */
package pmap_lookup_ref_pkg;

  import pmap_pkg::*;

  localparam int unsigned KEY_BITS = CTX_KEY_WORDS * 32;
  localparam int unsigned IMAGE_BYTES = 52;
  // epochs wrap at 2^EPOCH_W (build configurations table)
  localparam int unsigned EPOCH_MOD = 1 << EPOCH_W;
  localparam int unsigned MSB_EPOCH = EPOCH_MOD / 2;
  localparam int unsigned EXPIRY_WORD = 13;
  localparam int unsigned TIMEOUT_WORD = 6;
  localparam int unsigned TIMEOUT_BITS = 23;
  // bucket polynomials of ways 0 to 3, normal form
  localparam bit [31:0] WAY_POLYNOMIAL[4] = '{
      32'h04C1_1DB7,
      32'h1EDC_6F41,
      32'h741B_8CD7,
      32'h8141_41AB
  };
  localparam int unsigned STASH_BASE = TABLE_LOCATIONS;
  localparam int unsigned NO_LOCATION = 32'hFFFF_FFFF;
  // a feedback element rides in the low key word pair, its cid_high flag at bit 15
  localparam int unsigned ELEMENT_CID_HIGH_BIT = 15;

  typedef bit [KEY_BITS-1:0] key_t;

  // reflected crc-32, initial value and final xor all ones, as zlib with 0x04C11DB7
  function automatic bit [31:0] reflected_crc32(input bit [31:0] polynomial,
                                                input byte unsigned data[$]);
    /* verilator no_inline_task */
    bit [31:0] crc;
    bit [31:0] reversed;
    for (int index = 0; index < 32; index++) begin
      reversed[index] = polynomial[31-index];
    end
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc ^= 32'(data[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ reversed) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic bit [31:0] zlib_crc32(input byte unsigned data[$]);
    return reflected_crc32(WAY_POLYNOMIAL[0], data);
  endfunction

  // word w of a key as software writes it
  function automatic bit [31:0] key_word(input key_t key, input int unsigned word);
    return key[32*word+:32];
  endfunction

  function automatic void set_field(ref key_t key, input int unsigned word, input int unsigned low,
                                    input int unsigned width, input bit [127:0] value);
    /* verilator no_inline_task */
    for (int unsigned index = 0; index < width; index++) begin
      key[32*word+low+index] = value[index];
    end
  endfunction

  function automatic bit [127:0] get_field(input key_t key, input int unsigned word,
                                           input int unsigned low, input int unsigned width);
    /* verilator no_inline_task */
    bit [127:0] value;
    value = '0;
    for (int unsigned index = 0; index < width; index++) begin
      value[index] = key[32*word+low+index];
    end
    return value;
  endfunction

  // key word fields (interface document, key word table)
  function automatic int unsigned key_expiry(input key_t key);
    return int'(get_field(key, EXPIRY_WORD, 0, 24));
  endfunction
  function automatic int unsigned key_profile(input key_t key);
    return int'(get_field(key, 0, 16, 3));
  endfunction
  function automatic int unsigned key_mode(input key_t key);
    return int'(get_field(key, 0, 19, 2));
  endfunction
  function automatic int unsigned key_kind(input key_t key);
    return int'(get_field(key, 0, 21, 2));
  endfunction
  function automatic bit key_ipv6(input key_t key);
    return key[23];
  endfunction
  function automatic bit key_valid(input key_t key);
    return key[31];
  endfunction

  // every field the key word lists
  function automatic key_t listed_bits();
    /* verilator no_inline_task */
    key_t mask;
    mask = '0;
    set_field(mask, 0, 16, 9, '1);
    set_field(mask, 0, 31, 1, '1);
    set_field(mask, 1, 0, 31, '1);
    for (int unsigned word = 2; word < 12; word++) begin
      set_field(mask, word, 0, 32, '1);
    end
    set_field(mask, 12, 0, 20, '1);
    set_field(mask, EXPIRY_WORD, 0, 24, '1);
    return mask;
  endfunction

  // fields a key matches on
  function automatic key_t match_mask(input key_t key);
    /* verilator no_inline_task */
    key_t mask;
    int unsigned kind;
    mask = '0;
    kind = key_kind(key);
    set_field(mask, 0, 19, 2, '1);
    set_field(mask, 1, 0, 8, '1);
    if (key_mode(key) == 2) begin
      set_field(mask, 1, 16, 15, '1);
    end else begin
      set_field(mask, 0, 16, 3, '1);
      set_field(mask, 0, 21, 3, '1);
      set_field(mask, 1, 8, 8, '1);
      for (int unsigned word = 4; word < 12; word++) begin
        set_field(mask, word, 0, 32, '1);
      end
      if ((kind == 1) || (kind == 2)) begin
        set_field(mask, 2, 0, 32, '1);
      end
      if (kind == 2) begin
        set_field(mask, 3, 0, 32, '1);
      end
      if (key_ipv6(key)) begin
        set_field(mask, 12, 0, 20, '1);
      end
    end
    return mask;
  endfunction

  function automatic bit same_key(input key_t entry, input key_t probe);
    /* verilator no_inline_task */
    key_t mask;
    mask = match_mask(probe);
    return (entry & mask) == (probe & mask);
  endfunction

  // bucket of way w: the way's crc-32 over the 52-byte hash image
  function automatic int unsigned bucket_of(input key_t key, input int unsigned way);
    /* verilator no_inline_task */
    byte unsigned message[$];
    key_t image;
    bit [31:0] word;
    image = key & match_mask(key);
    for (int unsigned index = 0; index < IMAGE_BYTES / 4; index++) begin
      word = key_word(image, index);
      message.push_back(word[31:24]);
      message.push_back(word[23:16]);
      message.push_back(word[15:8]);
      message.push_back(word[7:0]);
    end
    return int'(reflected_crc32(WAY_POLYNOMIAL[way], message) & (BUCKETS - 1));
  endfunction

  // profile fields the lookup uses (profile entry table)
  typedef struct {
    int unsigned kind;
    bit          ipv6;
    int unsigned timeout;
    int unsigned max_header;
    int unsigned max_packet;
  } profile_t;

  function automatic profile_raw_t profile_raw(input profile_t profile, input int unsigned window);
    /* verilator no_inline_task */
    profile_raw_t raw;
    raw = '0;
    raw[1:0] = 2'(profile.kind);
    raw[2] = profile.ipv6;
    raw[12:8] = 5'(window);
    raw[TIMEOUT_WORD*32+:TIMEOUT_BITS] = TIMEOUT_BITS'(profile.timeout);
    raw[96+:8] = 8'(profile.max_header);
    raw[112+:16] = 16'(profile.max_packet);
    return raw;
  endfunction

  function automatic int unsigned header_bytes(input int unsigned kind, input bit ipv6);
    int unsigned length;
    length = ipv6 ? 40 : 20;
    if ((kind == 1) || (kind == 2)) begin
      length += 8;
    end
    if (kind == 2) begin
      length += 12;
    end
    return length;
  endfunction

  function automatic bit within_limits(input profile_t profile, input int unsigned header_length,
                                       input int unsigned packet_length);
    return (profile.max_header != 0) && (profile.max_packet != 0) &&
        (header_length <= profile.max_header) && (packet_length <= profile.max_packet);
  endfunction

  // sweep position and the timeout rule, for the view (pointer, epoch) of a decision
  function automatic int unsigned position_of(input int unsigned location);
    if (location < STASH_BASE) begin
      return location;
    end
    return (location - STASH_BASE) * STASH_STRIDE;
  endfunction

  function automatic bit timed_out(input key_t entry, input int unsigned location,
                                   input int unsigned pointer, input int unsigned epoch);
    /* verilator no_inline_task */
    int unsigned last_visit;
    last_visit = (position_of(location) < pointer) ? epoch : (epoch + EPOCH_MOD - 1) % EPOCH_MOD;
    return key_valid(
        entry
    ) && (((last_visit + EPOCH_MOD - key_expiry(
        entry
    )) % EPOCH_MOD) < MSB_EPOCH);
  endfunction

  function automatic int unsigned touch_expiry(input int unsigned location,
                                               input int unsigned pointer, input int unsigned epoch,
                                               input int unsigned timeout);
    /* verilator no_inline_task */
    return (epoch + timeout + ((position_of(location) < pointer) ? 1 : 0)) % EPOCH_MOD;
  endfunction

  function automatic int unsigned ctx_id_of(input int unsigned location);
    if (location < STASH_BASE) begin
      return location;
    end
    return 32'h4000 | (location - STASH_BASE);
  endfunction

  // operation presented to the model at its decision
  typedef enum {
    REF_NONE,
    REF_COMPRESS,
    REF_DECOMP_IR,
    REF_DECOMP_OTHER,
    REF_INSERT,
    REF_DELETE,
    REF_READOUT,
    REF_INVALIDATE,
    REF_FEEDBACK
  } ref_op_e;

  typedef struct {
    ref_op_e     op;
    key_t        key;
    int unsigned bank;
    int unsigned port;
    int unsigned profile;
    int unsigned header_length;
    int unsigned packet_length;
    bit          ir_fail;
    bit          length_carried;
    int unsigned ip_length;
    int unsigned payload_length;
    int unsigned payload_length_checksum;
    bit          checksum_past_end;
    int unsigned ctx_id;
    int unsigned expiry;
  } ref_request_t;

  typedef struct {
    bit          hit;
    bit          learned;
    bit          no_room;
    bit          stale;
    bit          ctx_valid;
    int unsigned ctx_id;
    bit          readout_error;
    key_t        key;
    bit          drop;
    reason_e     reason;
    bit          pass_no_room;
    bit          write;
    int unsigned write_location;
    key_t        write_word;
    bit          learn_event;
    bit          no_room_event;
    bit          invalidate_cleared;
    bit          reused_location;
    bit          after_invalidate;
    bit          ahead_location;
    bit          placed;
    bit          present;
    int unsigned result_ctx_id;
    bit          key_checksum;
    bit          length_fail;
    bit          feedback_no_ctx;
    bit          feedback_not_comp;
    int unsigned target_location;
  } ref_outcome_t;

  function automatic ref_request_t empty_request();
    /* verilator no_inline_task */
    ref_request_t request;
    request.op             = REF_NONE;
    request.key            = '0;
    request.bank           = 0;
    request.port           = 0;
    request.profile        = 0;
    request.header_length  = 0;
    request.packet_length  = 0;
    request.ir_fail        = 1'b0;
    request.length_carried = 1'b0;
    request.ip_length      = 0;
    request.payload_length = 0;
    request.payload_length_checksum = 0;
    request.checksum_past_end = 1'b0;
    request.ctx_id         = 0;
    request.expiry         = 0;
    return request;
  endfunction

  function automatic ref_outcome_t empty_outcome();
    /* verilator no_inline_task */
    ref_outcome_t outcome;
    outcome.hit             = 1'b0;
    outcome.learned         = 1'b0;
    outcome.no_room         = 1'b0;
    outcome.stale           = 1'b0;
    outcome.ctx_valid       = 1'b0;
    outcome.ctx_id          = 0;
    outcome.readout_error   = 1'b0;
    outcome.key             = '0;
    outcome.drop            = 1'b0;
    outcome.reason          = REASON_NONE;
    outcome.pass_no_room    = 1'b0;
    outcome.write           = 1'b0;
    outcome.write_location  = 0;
    outcome.write_word      = '0;
    outcome.learn_event     = 1'b0;
    outcome.no_room_event   = 1'b0;
    outcome.invalidate_cleared = 1'b0;
    outcome.reused_location = 1'b0;
    outcome.after_invalidate = 1'b0;
    outcome.ahead_location  = 1'b0;
    outcome.placed          = 1'b0;
    outcome.present         = 1'b0;
    outcome.result_ctx_id   = 0;
    outcome.key_checksum    = 1'b0;
    outcome.length_fail     = 1'b0;
    outcome.feedback_no_ctx    = 1'b0;
    outcome.feedback_not_comp  = 1'b0;
    outcome.target_location    = NO_LOCATION;
    return outcome;
  endfunction

  // sequential key table: locations 0 to TABLE_LOCATIONS - 1, then the stash
  /* verilator lint_off DECLFILENAME */
  class lookup_model;
    key_t        entries[int unsigned];
    // locations whose last write was a timeout invalidate
    bit          cleared_by_timeout[int unsigned];
    profile_t    profiles              [2][PROFILES];
    int unsigned last_write_location;
    bit          last_write_valid;

    function new();
      last_write_valid = 1'b0;
    endfunction

    function void reset();
      entries.delete();
      cleared_by_timeout.delete();
      last_write_valid = 1'b0;
    endfunction

    function key_t entry(input int unsigned location);
      if (entries.exists(location)) begin
        return entries[location];
      end
      return '0;
    endfunction

    function void candidates(input key_t key, output int unsigned locations[$]);
      locations.delete();
      for (int unsigned way = 0; way < WAYS; way++) begin
        locations.push_back(way * BUCKETS + bucket_of(key, way));
      end
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        locations.push_back(STASH_BASE + index);
      end
    endfunction

    function ref_outcome_t decide(input ref_request_t request, input int unsigned pointer,
                                  input int unsigned epoch);
      ref_outcome_t outcome;
      int unsigned  locations       [$];
      int unsigned  hit_location;
      int unsigned  free_location;
      int unsigned  target;
      int unsigned  timeout;
      bit           key_op;
      key_t         word;
      profile_t     own_profile;
      profile_t     context_profile;
      int unsigned  context_length;

      outcome = empty_outcome();
      hit_location = NO_LOCATION;
      free_location = NO_LOCATION;
      key_op = (request.op == REF_COMPRESS) || (request.op == REF_DECOMP_IR) ||
          (request.op == REF_DECOMP_OTHER) || (request.op == REF_INSERT) ||
          (request.op == REF_DELETE);

      if (key_op) begin
        candidates(request.key, locations);
        foreach (locations[index]) begin
          word = entry(locations[index]);
          if (key_valid(word) && same_key(word, request.key)) begin
            if (timed_out(word, locations[index], pointer, epoch)) begin
              outcome.stale = 1'b1;
            end else if (hit_location == NO_LOCATION) begin
              hit_location = locations[index];
            end
          end
          if ((free_location == NO_LOCATION) && (!key_valid(
                  word
              ) || timed_out(
                  word, locations[index], pointer, epoch
              ))) begin
            free_location = locations[index];
          end
        end
        outcome.hit = (hit_location != NO_LOCATION);
        if (outcome.hit) begin
          outcome.stale = 1'b0;
        end
      end

      own_profile = profiles[request.bank][request.profile];
      case (request.op)
        REF_COMPRESS, REF_DECOMP_IR: begin
          if ((request.op == REF_DECOMP_IR) && request.ir_fail) begin
            outcome.drop   = 1'b1;
            outcome.reason = REASON_DROP_CRC;
          end else if (!within_limits(
                  own_profile, request.header_length, request.packet_length
              )) begin
            outcome.drop   = 1'b1;
            outcome.reason = REASON_DROP_LENGTH;
          end else if (outcome.hit) begin
            word = (request.op == REF_DECOMP_IR) ? request.key : entry(hit_location);
            write_entry(outcome, hit_location, word, touch_expiry(
                        hit_location, pointer, epoch, own_profile.timeout));
          end else if (free_location != NO_LOCATION) begin
            outcome.learned = 1'b1;
            outcome.learn_event = 1'b1;
            take_over(outcome, free_location);
            write_entry(outcome, free_location, request.key, touch_expiry(
                        free_location, pointer, epoch, own_profile.timeout));
          end else begin
            outcome.no_room = 1'b1;
            outcome.no_room_event = 1'b1;
            outcome.pass_no_room = 1'b1;
          end
        end
        REF_DECOMP_OTHER: begin
          if (!outcome.hit) begin
            outcome.drop   = 1'b1;
            outcome.reason = REASON_DROP_NO_CTX;
          end else begin
            word = entry(hit_location);
            context_profile = profiles[request.bank][key_profile(word)];
            if (request.length_carried) begin
              context_length = key_ipv6(word) ? 40 + request.ip_length : request.ip_length;
            end else begin
              context_length = header_bytes(key_kind(word), key_ipv6(word)) +
                  (word[24] ? request.payload_length_checksum : request.payload_length);
            end
            outcome.key_checksum = word[24];
            outcome.length_fail = !within_limits(
                context_profile, header_bytes(key_kind(word), key_ipv6(word)), context_length
            );
            // a malformed header is dropped ahead of the length check, with no touch
            if (word[24] && request.checksum_past_end) begin
              outcome.drop   = 1'b1;
              outcome.reason = REASON_DROP_FORMAT;
            end else if (outcome.length_fail) begin
              outcome.drop   = 1'b1;
              outcome.reason = REASON_DROP_LENGTH;
            end else begin
              write_entry(outcome, hit_location, word, touch_expiry(
                          hit_location, pointer, epoch, context_profile.timeout));
            end
          end
        end
        REF_INSERT: begin
          timeout = profiles[request.bank][key_profile(request.key)].timeout;
          if (outcome.hit) begin
            write_entry(outcome, hit_location, request.key, touch_expiry(
                        hit_location, pointer, epoch, timeout));
            outcome.placed = 1'b1;
            outcome.present = 1'b1;
            outcome.result_ctx_id = ctx_id_of(hit_location);
          end else if (free_location != NO_LOCATION) begin
            outcome.learned = 1'b1;
            take_over(outcome, free_location);
            write_entry(outcome, free_location, request.key, touch_expiry(
                        free_location, pointer, epoch, timeout));
            outcome.placed = 1'b1;
            outcome.result_ctx_id = ctx_id_of(free_location);
          end else begin
            outcome.no_room = 1'b1;
            outcome.no_room_event = 1'b1;
          end
        end
        REF_DELETE: begin
          if (outcome.hit) begin
            outcome.ctx_id = ctx_id_of(hit_location);
            clear_entry(outcome, hit_location);
            outcome.placed = 1'b1;
            outcome.present = 1'b1;
            outcome.result_ctx_id = ctx_id_of(hit_location);
          end
        end
        REF_READOUT: begin
          target = location_of(request.ctx_id, outcome.readout_error);
          outcome.ctx_id = request.ctx_id;
          if (!outcome.readout_error) begin
            outcome.key = entry(target);
          end
        end
        // an element applies to a valid, unexpired compression entry and is otherwise
        // ignored, and it never writes
        REF_FEEDBACK: begin
          target = location_of(request.ctx_id, outcome.readout_error);
          outcome.readout_error |= request.key[ELEMENT_CID_HIGH_BIT];
          outcome.ctx_id = request.ctx_id;
          word = '0;
          if (!outcome.readout_error) begin
            word = entry(target);
            outcome.key = word;
            outcome.target_location = target;
          end
          if (!key_valid(word) || timed_out(word, target, pointer, epoch)) begin
            outcome.feedback_no_ctx = 1'b1;
          end else if (key_mode(word) != MODE_COMPRESS) begin
            outcome.feedback_not_comp = 1'b1;
          end else begin
            outcome.ctx_valid = 1'b1;
          end
        end
        REF_INVALIDATE: begin
          target = location_of(request.ctx_id, outcome.readout_error);
          outcome.readout_error = 1'b0;
          outcome.ctx_id = request.ctx_id;
          word = entry(target);
          if (key_valid(word) && (key_expiry(word) == request.expiry)) begin
            outcome.hit = 1'b1;
            outcome.invalidate_cleared = 1'b1;
            clear_entry(outcome, target);
            cleared_by_timeout[target] = 1'b1;
          end
        end
        default: begin
        end
      endcase

      outcome.ahead_location = last_write_valid && outcome.write &&
          (outcome.write_location == last_write_location);
      last_write_valid = outcome.write;
      last_write_location = outcome.write_location;
      return outcome;
    endfunction

    function int unsigned location_of(input int unsigned ctx_id, output bit error);
      int unsigned entry_index;
      entry_index = ctx_id & 32'h3FFF;
      if ((ctx_id & 32'h4000) != 0) begin
        error = (entry_index >= STASH_DEPTH);
        return STASH_BASE + entry_index;
      end
      error = (entry_index >= TABLE_LOCATIONS);
      return entry_index;
    endfunction

    // a learning write over a valid entry takes over one that has timed out
    function void take_over(ref ref_outcome_t outcome, input int unsigned location);
      outcome.reused_location = key_valid(entry(location));
      outcome.after_invalidate = cleared_by_timeout.exists(location);
    endfunction

    function void write_entry(ref ref_outcome_t outcome, input int unsigned location,
                              input key_t key, input int unsigned expiry);
      key_t word;
      word = key & listed_bits();
      set_field(word, EXPIRY_WORD, 0, 24, 128'(expiry));
      set_field(word, 0, 31, 1, 128'(1));
      entries[location] = word;
      cleared_by_timeout.delete(location);
      outcome.write = 1'b1;
      outcome.write_location = location;
      outcome.write_word = word;
      outcome.ctx_valid = 1'b1;
      outcome.ctx_id = ctx_id_of(location);
      outcome.key = word;
    endfunction

    function void clear_entry(ref ref_outcome_t outcome, input int unsigned location);
      entries[location] = '0;
      cleared_by_timeout.delete(location);
      outcome.write = 1'b1;
      outcome.write_location = location;
      outcome.write_word = '0;
    endfunction

    // a visit after the decisions of its cycle: the expiry it times out, if any, and whether
    // it is the timing-out visit, the one in the expiry epoch, which counts
    function bit visit(input int unsigned location, input int unsigned epoch,
                       output int unsigned expiry, output bit counted);
      key_t word;
      word    = entry(location);
      expiry  = key_expiry(word);
      counted = key_valid(word) && (expiry == epoch);
      return key_valid(word) && (((epoch + EPOCH_MOD - expiry) % EPOCH_MOD) < MSB_EPOCH);
    endfunction

    function void set_profile(input int unsigned bank, input int unsigned index,
                              input profile_t profile);
      profiles[bank][index] = profile;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
/* verilator lint_on UNUSEDSIGNAL */
