package pmap_model_context_pkg;
  // classes share the file, and integer arguments are used in part
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  import pmap_pkg::*;
  import pmap_model_pkg::*;
  import pmap_model_crc_pkg::*;
  import pmap_model_fields_pkg::*;

  typedef struct {
    bit          is_key;
    int          index;
    key_word_t   key;
    state_word_t state;
  } undo_t;

  // a state write and the enabled cycle its operation was at S0
  typedef struct {
    longint      s0_cycle;
    int          index;
    state_word_t state;
  } state_write_t;

  // one decode candidate of a compressed packet
  typedef struct {
    bit [15:0] sn;
    bit [31:0] ts_scaled;
    bit [15:0] dts;
    bit [15:0] did;
    bit [15:0] ip_id;
  } candidate_t;

  // what the lookup makes of a feedback element
  typedef enum int {
    FEEDBACK_APPLIED,
    FEEDBACK_NO_CTX,
    FEEDBACK_NOT_COMP
  } feedback_decision_e;

  // the packet path with the context table, compressor and decompressor
  class pmap_context_model extends pmap_model;
    key_word_t   key_table  [CONTEXTS];
    state_word_t state_table[CONTEXTS];

    // the sweep as a packet at its lookup sees it; without it no entry ever times out
    bit          timeouts_modelled;
    epoch_count_t sweep_epoch;
    int unsigned sweep_pointer;

    // entries with the valid bit set
    bit          valid_entry[int];
    longint      sweep_now;

    // Timeouts that no read has seen yet, as the sweep position of their count event. The count
    // and the interrupt status bit move when a read or a clear passes that event.
    longint      timeout_event[$];
    bit          timeout_status_seen;

    // timed-out entries whose invalidate may still be on its way, and the recent visits that may
    // hold places in the invalidate queue
    longint      expired_visit[int];
    key_word_t   expired_key[int];
    bit          expired_queued[int];
    longint      invalidate_recent[$];

    // a readout of a timed-out entry that may come before or after its invalidate
    bit          readout_open;
    key_word_t   readout_old_key;

    // context operation registers and the operation waiting for its maintenance slot
    logic        [31:0] operation_key  [CTX_KEY_WORDS];
    logic        [31:0] operation_state[STATE_WORDS];
    logic        [31:0] operation_id;
    int                 operation_pending;
    bit                 readout_done;

    // an operation run here but not yet seen done at the port, and CTX_RESULT
    bit                 operation_in_flight;
    logic        [31:0] operation_result;

    // feedback elements decided so far, and those whose lookup cycle is known only within a
    // range over which their decision changes
    int          feedback_applied;
    feedback_decision_e feedback_open_low[$];
    feedback_decision_e feedback_open_high[$];

    // elements in the output FIFO, oldest first
    fb_element_t output_fifo[$];

    // writes of a trial prediction, undone afterwards
    bit          trial;
    undo_t       journal    [$];

    // Recent state writes, kept so that a reset can take back those of operations it cut before
    // their write at S25. The testbench sets s0_cycle before it runs an operation, and with
    // s0_cycle negative nothing is kept.
    localparam longint WRITE_STAGE = 25;
    longint       s0_cycle;
    state_write_t recent_writes[$];

    function new();
      super.new();
      clear_contexts();
      timeouts_modelled = 1'b0;
      sweep_epoch = '0;
      sweep_pointer = 0;
      trial = 1'b0;
      s0_cycle = -1;
      feedback_clear();
    endfunction

    function void reset();
      super.reset();
      clear_contexts();
      foreach (operation_key[w]) operation_key[w] = '0;
      foreach (operation_state[w]) operation_state[w] = '0;
      operation_id = '0;
      operation_pending = 0;
      readout_done = 1'b0;
      operation_in_flight = 1'b0;
      operation_result = '0;
      sweep_epoch = '0;
      sweep_pointer = 0;
      feedback_clear();
    endfunction

    // Power-up contents of one state location, which the testbench chose before the first
    // clock edge. Only the tag of a later learn or insert depends on them.
    function void power_up_state(int index, state_word_t word);
      state_table[index] = word;
    endfunction

    // table or stash index of a context ID, -1 outside both
    static function int index_of(ctx_id_t id);
      if (id[CTX_ID_W-1]) begin
        if (int'(id[CTX_ID_W-2:0]) >= int'(STASH_DEPTH)) return -1;
        return int'(TABLE_LOCATIONS) + int'(id[CTX_ID_W-2:0]);
      end
      if (int'(id) >= int'(TABLE_LOCATIONS)) return -1;
      return int'(id);
    endfunction

    function compressor_state_t compressor_of(ctx_id_t id);
      return unpack_compressor(state_table[index_of(id)]);
    endfunction

    function decompressor_state_t decompressor_of(ctx_id_t id);
      return unpack_decompressor(state_table[index_of(id)]);
    endfunction

    // reset clears the key table and leaves the state table as it was
    function void clear_contexts();
      foreach (key_table[i]) key_table[i] = '0;
      valid_entry.delete();
      journal.delete();
      timeouts_modelled = 1'b0;
      sweep_now = 0;
      timeout_event.delete();
      timeout_status_seen = 1'b0;
      expired_visit.delete();
      expired_key.delete();
      expired_queued.delete();
      invalidate_recent.delete();
      readout_open = 1'b0;
      readout_old_key = '0;
    endfunction

    // table access

    function profile_t profile_of(int bank, int index);
      return profile_from_words(tables.profile[bank][index]);
    endfunction

    function format_t format_of(int bank, int index);
      return format_from_words(tables.format[bank][index]);
    endfunction

    function crc_setting_t crc_of(int bank, int index);
      return crc_from_words(index, tables.crc[bank][index]);
    endfunction

    function logic [31:0] crc_over(int bank, int index, fields_t f, bit with_ts,
                                   bit with_length, bit with_mode = 1'b0);
      byte unsigned image[$];
      crc_image(image, f, with_ts, with_length, with_mode);
      return crc_compute(crc_of(bank, index), image);
    endfunction

    // key table

    static function ctx_id_t context_id(int index);
      if (index < int'(TABLE_LOCATIONS)) return ctx_id_t'(index);
      return ctx_id_t'((1 << (CTX_ID_W - 1)) | (index - int'(TABLE_LOCATIONS)));
    endfunction

    static function int sweep_position(int index);
      if (index < int'(TABLE_LOCATIONS)) return index;
      return (index - int'(TABLE_LOCATIONS)) * int'(STASH_STRIDE);
    endfunction

    function void write_key(int index, key_word_t value);
      if (trial) journal.push_back('{1'b1, index, key_table[index], '0});
      key_table[index] = value;
      if (value[KEY_VALID]) valid_entry[index] = 1'b1;
      else valid_entry.delete(index);
      if (value[KEY_VALID] && !trial) begin
        expired_visit.delete(index);
        expired_key.delete(index);
        expired_queued.delete(index);
      end
    endfunction

    function void write_state(int index, state_word_t value);
      if (trial) journal.push_back('{1'b0, index, '0, state_table[index]});
      else if (s0_cycle >= 0) begin
        recent_writes.push_back('{s0_cycle, index, state_table[index]});
        while (recent_writes[0].s0_cycle < s0_cycle - 2 * WRITE_STAGE)
          void'(recent_writes.pop_front());
      end
      state_table[index] = value;
    endfunction

    // Reset asserted after enabled cycle reset_cycle - 1. An operation at S0 in enabled cycle c
    // writes at the end of cycle c + WRITE_STAGE, so the later ones are lost and wrote nothing.
    function void lose_writes(longint reset_cycle);
      for (int i = recent_writes.size() - 1; i >= 0; i--)
        if (recent_writes[i].s0_cycle + WRITE_STAGE >= reset_cycle)
          state_table[recent_writes[i].index] = recent_writes[i].state;
      recent_writes.delete();
    endfunction

    function void trial_begin();
      trial = 1'b1;
      journal.delete();
    endfunction

    function void trial_undo();
      while (journal.size() != 0) begin
        undo_t entry;
        entry = journal.pop_back();
        if (entry.is_key) begin
          key_table[entry.index] = entry.key;
          if (entry.key[KEY_VALID]) valid_entry[entry.index] = 1'b1;
          else valid_entry.delete(entry.index);
        end else state_table[entry.index] = entry.state;
      end
      trial = 1'b0;
    endfunction

    function bit timed_out(int index);
      epoch_count_t visit;
      epoch_count_t expiry;
      if (!timeouts_modelled) return 1'b0;
      expiry = key_table[index][KEY_EXPIRY+:EPOCH_BITS];
      visit = sweep_position(index) < int'(sweep_pointer) ? sweep_epoch :
          sweep_epoch - epoch_count_t'(1);
      return epoch_count_t'(visit - expiry) < epoch_count_t'(1 << (EPOCH_BITS - 1));
    endfunction

    // The sweep view in sweep positions since epoch 0, pointer 0. Every entry whose timing-out
    // visit lies in the past is free from then on and counted at the visit. Its invalidate waits
    // in a queue of four places and decides within INVALIDATE_BOUND positions of the visit, unless
    // the queue may have been full, when it waits for a later pass.
    localparam longint TIMEOUT_EVENT_DELAY = 3;
    localparam int INVALIDATE_PLACES = 4;
    localparam longint INVALIDATE_BOUND = 276;
    localparam longint INVALIDATE_EARLIEST = 20;

    function void sweep_to(longint position);
      int expired[$];
      longint visit_of[int];
      sweep_epoch = epoch_count_t'(position / longint'(TABLE_LOCATIONS));
      sweep_pointer = int'(position % longint'(TABLE_LOCATIONS));
      timeouts_modelled = 1'b1;
      if (trial) return;
      sweep_now = position;
      foreach (valid_entry[index]) begin
        longint visit_epoch;
        epoch_count_t last_visit;
        int at;
        if (!timed_out(index)) continue;
        last_visit = sweep_position(index) < int'(sweep_pointer) ? sweep_epoch :
            sweep_epoch - epoch_count_t'(1);
        visit_epoch = position / longint'(TABLE_LOCATIONS) -
            (sweep_position(index) < int'(sweep_pointer) ? 0 : 1) -
            longint'(epoch_count_t'(last_visit - key_table[index][KEY_EXPIRY+:EPOCH_BITS]));
        visit_of[index] = visit_epoch * longint'(TABLE_LOCATIONS) + longint'(sweep_position(index));
        at = expired.size();
        while (at > 0 && visit_of[expired[at-1]] > visit_of[index]) at--;
        expired.insert(at, index);
      end

      foreach (expired[i]) begin
        key_word_t cleared;
        longint visit;
        int at;
        int index;
        index = expired[i];
        visit = visit_of[index];
        while (invalidate_recent.size() != 0 && invalidate_recent[0] <= visit - INVALIDATE_BOUND)
          void'(invalidate_recent.pop_front());
        expired_key[index] = key_table[index];
        expired_visit[index] = visit;
        expired_queued[index] = invalidate_recent.size() < INVALIDATE_PLACES;
        invalidate_recent.push_back(visit);
        cleared = '0;
        write_key(index, cleared);
        global_counter[GCNT_TIMEOUTS]++;
        irq_status[IRQ_TIMEOUT_BIT] = 1'b1;
        at = timeout_event.size();
        while (at > 0 && timeout_event[at-1] > visit + TIMEOUT_EVENT_DELAY) at--;
        timeout_event.insert(at, visit + TIMEOUT_EVENT_DELAY);
      end
    endfunction

    function bit timeout_address(logic [AXIL_ADDR_W-1:0] address);
      return address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS) ||
          address == REG_IRQ_STATUS;
    endfunction

    function reg_expect_t read_register(logic [AXIL_ADDR_W-1:0] address);
      reg_expect_t result;
      int offset;
      result = super.read_register(address);

      // key words after a readout, the expiry only where the sweep is placed
      offset = int'(address) - int'(REG_CTX_KEY_BASE);
      if (address == REG_CTX_ID) begin
        result.known = 1'b1;
        result.data  = operation_id;
      end else if (address == CTX_RESULT_ADDRESS) begin
        result.known = operation_pending == 0 && !operation_in_flight;
        result.data  = operation_result;
      end else if (offset >= 0 && offset < 4 * int'(CTX_KEY_WORDS) && offset % 4 == 0) begin
        result.known = operation_pending == 0 && !operation_in_flight && !readout_open &&
            (offset / 4 != KEY_EXPIRY / 32 || timeouts_modelled);
        result.data  = operation_key[offset/4];
      end
      offset = int'(address) - int'(REG_CTX_STATE_BASE);
      if (offset >= 0 && offset < 4 * int'(STATE_WORDS) && offset % 4 == 0) begin
        result.known = operation_pending == 0 && !operation_in_flight && readout_done;
        result.data  = operation_state[offset/4];
      end

      // settled by timeout_read_ok at the cycle the read samples
      if (timeouts_modelled && timeout_address(address)) result.known = 1'b0;
      if (feedback_open_low.size() != 0 && feedback_ignore_address(address)) result.known = 1'b0;
      return result;
    endfunction

    // Every timeout whose count event lies at least two cycles before the sample cycle is seen,
    // and none later. An event in cycle e counts at the end of cycle e + 1, so a sample at the
    // sweep position after it sees it only where the pipeline stood still in between, which the
    // caller gives as not fresh.
    function void settle_timeouts(longint position, bit fresh);
      while (timeout_event.size() != 0 && position - longint'(fresh) >= timeout_event[0] + 1) begin
        void'(timeout_event.pop_front());
        timeout_status_seen = 1'b1;
      end
    endfunction

    function int timeouts_pending();
      return timeout_event.size();
    endfunction

    // a read the model left open, at the sweep position of its sample cycle
    function bit timeout_read_ok(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data,
                                 longint position, bit fresh);
      logic [31:0] status;
      int offset;
      if (position > sweep_now) sweep_to(position);
      settle_timeouts(position, fresh);
      if (address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS))
        return data == global_counter[GCNT_TIMEOUTS] - 32'(timeout_event.size());
      if (address == REG_IRQ_STATUS) begin
        status = 32'(irq_status);
        status[IRQ_TIMEOUT_BIT] = timeout_status_seen;
        return data == status;
      end
      offset = int'(address) - int'(REG_CTX_KEY_BASE);
      if (readout_open && offset >= 0 && offset < 4 * int'(CTX_KEY_WORDS) && offset % 4 == 0)
        return data == '0 || data == readout_old_key[32*(offset/4)+:32];
      return 1'b1;
    endfunction

    function string timeout_read_range(logic [AXIL_ADDR_W-1:0] address);
      logic [31:0] status;
      int offset;
      if (address == REG_IRQ_STATUS) begin
        status = 32'(irq_status);
        status[IRQ_TIMEOUT_BIT] = timeout_status_seen;
        return $sformatf("%08h", status);
      end
      offset = int'(address) - int'(REG_CTX_KEY_BASE);
      if (readout_open && offset >= 0 && offset < 4 * int'(CTX_KEY_WORDS) && offset % 4 == 0)
        return $sformatf("zero or %08h", readout_old_key[32*(offset/4)+:32]);
      return $sformatf("%0d with %0d timeouts still to count",
                       global_counter[GCNT_TIMEOUTS] - 32'(timeout_event.size()),
                       timeout_event.size());
    endfunction

    // A clear of the count or of IRQ_TIMEOUT executes in its own cycle. Timeouts counted before
    // it are lost, and those counted in it or later stay.
    function void timeout_write_done(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data,
                                     logic [3:0] strobe, longint position, bit fresh);
      if (!timeouts_modelled) return;
      if (position > sweep_now) sweep_to(position);
      settle_timeouts(position, fresh);
      if (address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS) && strobe != 0)
        global_counter[GCNT_TIMEOUTS] = 32'(timeout_event.size());
      if (address == REG_IRQ_STATUS && strobe[IRQ_TIMEOUT_BIT/8] && data[IRQ_TIMEOUT_BIT]) begin
        timeout_status_seen = 1'b0;
        irq_status[IRQ_TIMEOUT_BIT] = timeout_event.size() != 0;
      end
    endfunction

    function bit live(int index);
      return key_table[index][KEY_VALID] && !timed_out(index);
    endfunction

    function void locations_of(key_word_t key, ref int location[WAYS]);
      for (int w = 0; w < int'(WAYS); w++)
        location[w] = w * int'(BUCKETS) + int'(bucket_of(key, w));
    endfunction

    // lowest way, then lowest stash index
    function int lookup(key_word_t key, ref int location[WAYS]);
      key_word_t mask;
      mask = match_mask(key);
      for (int w = 0; w < int'(WAYS); w++)
        if (live(location[w]) && ((key_table[location[w]] ^ key) & mask) == '0) return location[w];
      for (int s = 0; s < int'(STASH_DEPTH); s++) begin
        int index;
        index = int'(TABLE_LOCATIONS) + s;
        if (live(index) && ((key_table[index] ^ key) & mask) == '0) return index;
      end
      return -1;
    endfunction

    function int free_location(ref int location[WAYS]);
      for (int w = 0; w < int'(WAYS); w++) if (!live(location[w])) return location[w];
      for (int s = 0; s < int'(STASH_DEPTH); s++)
        if (!live(int'(TABLE_LOCATIONS) + s)) return int'(TABLE_LOCATIONS) + s;
      return -1;
    endfunction

    function void touch(int index, int timeout);
      key_word_t key;
      key = key_table[index];
      key[KEY_EXPIRY+:EPOCH_BITS] = epoch_count_t'(sweep_epoch + epoch_count_t'(timeout) +
          epoch_count_t'(sweep_position(index) < int'(sweep_pointer)));
      write_key(index, key);
    endfunction

    function void place_key(int index, key_word_t key);
      key[KEY_VALID] = 1'b1;
      key[KEY_EXPIRY+:EPOCH_BITS] = key_table[index][KEY_EXPIRY+:EPOCH_BITS];
      write_key(index, key);
    endfunction

    // control operations, called in their order among the packets

    // CTX_RESULT: placed, present and the context ID written or cleared
    static function logic [31:0] result_word(bit placed, bit present, int index);
      logic [31:0] word;
      word = '0;
      word[0] = placed;
      word[1] = present;
      if (placed) word[30:16] = context_id(index);
      return word;
    endfunction

    function bit control_insert(key_word_t key, int bank);
      int location[WAYS];
      int index;
      bit present;
      key[KEY_VALID] = 1'b0;
      key[KEY_EXPIRY+:EPOCH_BITS] = '0;
      locations_of(key, location);
      index = lookup(key, location);
      present = index >= 0;
      if (index < 0) index = free_location(location);
      finish_operation();
      if (index < 0) begin
        irq_status[IRQ_NO_ROOM_BIT] = 1'b1;
        operation_result = '0;
        return 1'b0;
      end
      operation_result = result_word(1'b1, present, index);
      place_key(index, key);
      touch(index, profile_of(bank, int'(key[KEY_PROFILE+:3])).timeout);
      write_state(index, inserted_state(index, key));
      return 1'b1;
    endfunction

    // the none state, with the next tag for a compression entry
    function state_word_t inserted_state(int index, key_word_t key);
      state_word_t word;
      word = '0;
      if (key[KEY_MODE+:2] == MODE_COMPRESS)
        word[336+:4] = next_incarnation(state_incarnation(state_table[index]));
      return word;
    endfunction

    function bit control_delete(key_word_t key);
      int location[WAYS];
      int index;
      key_word_t cleared;
      locations_of(key, location);
      index = lookup(key, location);
      finish_operation();
      if (index < 0) begin
        operation_result = '0;
        return 1'b0;
      end
      operation_result = result_word(1'b1, 1'b1, index);
      cleared = '0;
      write_key(index, cleared);
      return 1'b1;
    endfunction

    // false for an ID outside the table and stash
    function bit control_readout(ctx_id_t id, output key_word_t key, output state_word_t state);
      int index;
      finish_operation();
      key = '0;
      state = '0;
      if (id[CTX_ID_W-1]) begin
        if (int'(id[CTX_ID_W-2:0]) >= int'(STASH_DEPTH)) return 1'b0;
        index = int'(TABLE_LOCATIONS) + int'(id[CTX_ID_W-2:0]);
      end else begin
        if (int'(id) >= int'(TABLE_LOCATIONS)) return 1'b0;
        index = int'(id);
      end
      key = key_table[index];
      state = state_table[index];

      // the old word until the invalidate can have decided, zero once it must have
      if (expired_visit.exists(index) && !key[KEY_VALID]) begin
        longint since;
        since = sweep_now - expired_visit[index];
        if (since <= INVALIDATE_EARLIEST) key = expired_key[index];
        else if (since <= INVALIDATE_BOUND || !expired_queued[index]) begin
          readout_open = 1'b1;
          readout_old_key = expired_key[index];
        end
      end
      return 1'b1;
    endfunction

    // operation registers; the operation itself runs when the testbench sees it enter S0
    function reg_expect_t write_register(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data,
                                         logic [3:0] strobe = 4'hF);
      reg_expect_t result;
      logic [31:0] enable;
      int offset;
      logic [COUNTER_W-1:0] count;
      logic status;
      count = global_counter[GCNT_TIMEOUTS];
      status = irq_status[IRQ_TIMEOUT_BIT];
      result = super.write_register(address, data, strobe);
      if (timeouts_modelled) begin
        global_counter[GCNT_TIMEOUTS] = count;
        irq_status[IRQ_TIMEOUT_BIT] = status;
      end
      for (int b = 0; b < 4; b++) enable[8*b+:8] = {8{strobe[b]}};
      offset = int'(address) - int'(REG_CTX_KEY_BASE);
      if (address != REG_CTX_CMD && address != REG_CTX_ID &&
          !(offset >= 0 && offset < 4 * int'(CTX_KEY_WORDS) && offset % 4 == 0))
        return result;
      result.known = 1'b1;
      if (operation_pending != 0) begin
        result.resp = RESP_SLVERR;
        return result;
      end
      // the operation run here may not have finished yet, so the answer is open
      if (operation_in_flight) result.known = 1'b0;
      if (address == REG_CTX_CMD) begin
        if (strobe[0] && data[1:0] != 2'd0) begin
          operation_pending = int'(data[1:0]);
          operation_result = '0;
        end
      end else if (address == REG_CTX_ID) begin
        operation_id = merge(operation_id, data, enable) & 32'h0000_7FFF;
      end else begin
        operation_key[offset/4] = merge(operation_key[offset/4], data, enable);
      end
      return result;
    endfunction

    function void run_pending_operation();
      key_word_t key;
      state_word_t state;
      bit found;
      for (int w = 0; w < int'(CTX_KEY_WORDS); w++) key[32*w+:32] = operation_key[w];
      readout_open = 1'b0;
      case (operation_pending)
        1: void'(control_insert(key, bank_active));
        2: void'(control_delete(key));
        3: begin
          found = control_readout(ctx_id_t'(operation_id), key, state);
          if (found) begin
            for (int w = 0; w < int'(CTX_KEY_WORDS); w++) operation_key[w] = key[32*w+:32];
            for (int w = 0; w < int'(STATE_WORDS); w++) operation_state[w] = state[32*w+:32];
          end
          readout_done = 1'b1;
          operation_result = '0;
        end
        default: ;
      endcase
      operation_pending = 0;
      operation_in_flight = 1'b1;
    endfunction

    // the testbench has read CTX_STATUS.done after the operation ran here
    function void operation_seen_done();
      if (operation_pending == 0) operation_in_flight = 1'b0;
    endfunction

    function void finish_operation();
      global_counter[GCNT_CTX_OPS]++;
      irq_status[IRQ_CTX_DONE_BIT] = 1'b1;
    endfunction

    // the compression key a frame looks up under a bank, false where it looks up none
    function bit key_of_frame(pmap_frame frame, int bank, output key_word_t key);
      pmap_expect outcome;
      profile_t profile;
      fields_t f;
      carrier_entry_t carrier;
      key = '0;
      outcome = new(frame, bank);
      carrier = tables.carrier_entry(bank, frame.carrier);
      parse(outcome, carrier.parse_start);
      classify(outcome, carrier);
      if (outcome.drop || outcome.meta.mode != MODE_COMPRESS) return 1'b0;
      profile = profile_of(bank, int'(outcome.profile));
      f = packet_fields(outcome, profile.kind, profile.ipv6, profile.stride);
      key = key_of(f, MODE_COMPRESS, int'(outcome.profile), int'(frame.carrier), '0);
      key &= match_mask(key);
      return 1'b1;
    endfunction

    // outcome helpers

    function void pass_with(pmap_expect outcome, reason_e reason, int index = -1);
      pass_through(outcome);
      outcome.meta = '0;
      outcome.meta.mode = MODE_PASS;
      outcome.meta.reason = reason;
      if (index >= 0) begin
        outcome.meta.ctx_valid = 1'b1;
        outcome.meta.ctx_id = context_id(index);
      end
    endfunction

    function void drop_with(pmap_expect outcome, reason_e reason, string why = "");
      outcome.drop = 1'b1;
      outcome.meta = '0;
      outcome.meta.reason = reason;
      outcome.note = why;
    endfunction

    function void not_predicted(pmap_expect outcome, string why);
      outcome.supported = 1'b0;
      outcome.unsupported_reason = why;
    endfunction

    function int reserved_beats(pmap_expect outcome);
      int growth;
      int length;
      growth = int'(tables.carrier_entry(outcome.bank, outcome.frame.carrier).growth_bytes);
      if (growth > int'(MAX_GROWTH_BYTES)) growth = int'(MAX_GROWTH_BYTES);
      length = outcome.frame.data.size();
      if (length <= int'(WINDOW_BYTES))
        return (length + growth + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES);
      return (length + int'(BEAT_BYTES) - 1) / int'(BEAT_BYTES) + 1;
    endfunction

    // egress frame: source bytes before offset, the new header, source bytes from skip on
    static function void splice(pmap_expect outcome, int offset, byte unsigned header[$],
                                int skip);
      byte unsigned source[];
      int length;
      source = outcome.frame.data;
      length = offset + header.size() + (source.size() > skip ? source.size() - skip : 0);
      outcome.data = new[length];
      for (int i = 0; i < offset; i++) outcome.data[i] = source[i];
      foreach (header[i]) outcome.data[offset+i] = header[i];
      for (int i = skip; i < source.size(); i++)
        outcome.data[offset+header.size()+i-skip] = source[i];
      outcome.new_length = offset + header.size();
      outcome.source_skip = skip;
    endfunction

    static function bit length_fits(profile_t profile, int header_length, int packet_length);
      return profile.max_header != 0 && profile.max_packet != 0 &&
          header_length <= profile.max_header && packet_length <= profile.max_packet;
    endfunction

    // profile fit of the parsed layers: 0 fits, 1 does not fit, 2 a layout the rules do not cover
    function int profile_fit(pmap_expect outcome, int kind, bit ipv6, output string why);
      phv_t phv;
      int ip_length;
      int payload;
      phv = outcome.phv;
      why = "";
      if (!phv.ip_valid || phv.ip.version6 != ipv6) begin
        why = "no IP layer of the profile version";
        return 1;
      end
      if ((kind == KIND_UDP || kind == KIND_RTP) && !phv.udp_valid) begin
        why = "no UDP layer";
        return 1;
      end
      if (kind == KIND_RTP && !phv.rtp_valid) begin
        why = "no RTP layer";
        return 1;
      end
      if (!ipv6) begin
        byte unsigned ip[$];
        if (phv.ip.ihl != 4'd5) begin
          why = "IHL not 5";
          return 1;
        end
        for (int i = 0; i < 20; i++) ip.push_back(frame_byte(outcome, int'(phv.ip_offset) + i));
        if (ipv4_checksum(ip) != 16'h0) begin
          why = "bad IPv4 header checksum";
          return 1;
        end
        if (phv.ip.flags[2] || phv.ip.flags[0] || phv.ip.fragment != 0) begin
          why = "fragment or reserved flag";
          return 1;
        end
      end
      ip_length = ipv6 ? 40 : 20;
      payload = ipv6 ? int'(phv.ip.length) : int'(phv.ip.length) - 20;
      if (kind == KIND_UDP || kind == KIND_RTP) begin
        if (int'(phv.udp.length) != payload) begin
          why = "UDP length differs from the IP payload length";
          return 1;
        end
        if (int'(phv.udp_offset) != int'(phv.ip_offset) + ip_length) begin
          why = "UDP layer not right behind the IP header";
          return 2;
        end
      end
      if (kind == KIND_RTP) begin
        if (phv.rtp.version != 2'd2 || phv.rtp.extension || phv.rtp.csrc_count != 0) begin
          why = "RTP version, extension or CSRC count";
          return 1;
        end
        if (int'(phv.rtp_offset) != int'(phv.udp_offset) + 8) begin
          why = "RTP layer not right behind UDP";
          return 2;
        end
      end
      return 0;
    endfunction

    static function byte unsigned frame_byte(pmap_expect outcome, int index);
      return index < outcome.frame.data.size() ? outcome.frame.data[index] : 8'h00;
    endfunction

    // field values of the parsed original header, sequence fields left to the compressor
    function fields_t packet_fields(pmap_expect outcome, int kind, bit ipv6, bit [15:0] stride);
      fields_t f;
      phv_t phv;
      phv = outcome.phv;
      f.kind = kind;
      f.ipv6 = ipv6;
      f.protocol = phv.ip.protocol;
      f.src_addr = ipv6 ? phv.ip.src_addr : 128'(phv.ip.src_addr[31:0]);
      f.dst_addr = ipv6 ? phv.ip.dst_addr : 128'(phv.ip.dst_addr[31:0]);
      f.flow_label = ipv6 ? phv.ip.flow_label : '0;
      f.tos = phv.ip.tos;
      f.ttl = phv.ip.ttl;
      f.df = !ipv6 && phv.ip.flags[1];
      f.ip_id = ipv6 ? '0 : phv.ip.ip_id;
      f.ip_length = phv.ip.length;
      if (kind == KIND_UDP || kind == KIND_RTP) begin
        f.src_port = phv.udp.src_port;
        f.dst_port = phv.udp.dst_port;
        f.udp_checksum = phv.udp.checksum;
        f.checksum_present = phv.udp.checksum != 0;
      end
      if (kind == KIND_RTP) begin
        f.ssrc = phv.rtp.ssrc;
        f.marker = phv.rtp.marker;
        f.payload_type = phv.rtp.payload_type;
        f.padding = phv.rtp.padding;
        f.sn = phv.rtp.sequence_number;
        f.timestamp = phv.rtp.timestamp;
        f.stride = stride;
        f.ts_scaled = f.timestamp / stride_used(stride);
        f.residue = f.timestamp - stride_used(stride) * f.ts_scaled;
      end
      return f;
    endfunction

    `include "pmap_model_compressor.svh"
    `include "pmap_model_decompressor.svh"
    `include "pmap_model_feedback.svh"
  endclass

endpackage
