    // feedback input

    function void feedback_clear();
      feedback_applied = 0;
      feedback_open_low.delete();
      feedback_open_high.delete();
      output_fifo.delete();
    endfunction

    static function bit feedback_reserved(fb_element_t element);
      return element.kind == FB_KIND_RESERVED || element.mode == FB_MODE_RESERVED;
    endfunction

    // true when the element enters the input FIFO
    function bit feedback_accept(fb_element_t element);
      if (feedback_reserved(element)) begin
        global_counter[GCNT_FB_IGNORE_RESERVED]++;
        return 1'b0;
      end
      case (element.kind)
        FB_ACK: global_counter[GCNT_FB_RX_ACK]++;
        FB_NACK: global_counter[GCNT_FB_RX_NACK]++;
        default: global_counter[GCNT_FB_RX_STATIC_NACK]++;
      endcase
      return 1'b1;
    endfunction

    // table or stash index an element names, -1 for none
    static function int feedback_index(fb_element_t element);
      if (element.cid_high) return -1;
      if (element.cid[CTX_ID_W-1]) begin
        if (int'(element.cid[CTX_ID_W-2:0]) >= int'(STASH_DEPTH)) return -1;
        return int'(TABLE_LOCATIONS) + int'(element.cid[CTX_ID_W-2:0]);
      end
      if (int'(element.cid) >= int'(TABLE_LOCATIONS)) return -1;
      return int'(element.cid);
    endfunction

    // timed out as seen by a lookup decision at a sweep position
    function bit timed_out_at(key_word_t key, int index, longint position);
      epoch_count_t epoch;
      epoch_count_t visit;
      epoch_count_t expiry;
      if (!timeouts_modelled) return 1'b0;
      epoch = epoch_count_t'(position / longint'(TABLE_LOCATIONS));
      visit = longint'(sweep_position(index)) < position % longint'(TABLE_LOCATIONS) ? epoch :
          epoch - epoch_count_t'(1);
      expiry = key[KEY_EXPIRY+:EPOCH_BITS];
      return epoch_count_t'(visit - expiry) < epoch_count_t'(1 << (EPOCH_BITS - 1));
    endfunction

    // The decision of an element whose lookup sees the sweep at a position. An entry that the
    // sweep has already cleared here is judged on its old word if its timing-out visit comes
    // after that position.
    function feedback_decision_e feedback_decision(fb_element_t element, longint position);
      key_word_t key;
      int index;
      index = feedback_index(element);
      if (index < 0) return FEEDBACK_NO_CTX;
      key = key_table[index];
      if (!key[KEY_VALID] && expired_visit.exists(index) && expired_visit[index] >= position)
        key = expired_key[index];
      if (!key[KEY_VALID] || timed_out_at(key, index, position)) return FEEDBACK_NO_CTX;
      if (key[KEY_MODE+:2] != MODE_COMPRESS) return FEEDBACK_NOT_COMP;
      return FEEDBACK_APPLIED;
    endfunction

    function void feedback_count(feedback_decision_e decision);
      case (decision)
        FEEDBACK_NO_CTX: global_counter[GCNT_FB_IGNORE_NO_CTX]++;
        FEEDBACK_NOT_COMP: global_counter[GCNT_FB_IGNORE_NOT_COMP]++;
        default: feedback_applied++;
      endcase
    endfunction

    // An element at S0 between two sweep positions of its lookup. It never touches the key word.
    // Where the entry times out inside that range the element's effect on the state is left out,
    // because the next packet of the flow learns afresh and the element moves no tag.
    function feedback_decision_e feedback_element(fb_element_t element, longint earliest,
                                                  longint latest);
      feedback_decision_e low;
      feedback_decision_e high;
      low  = feedback_decision(element, earliest);
      high = feedback_decision(element, latest);
      if (low == high) begin
        feedback_count(low);
        if (low == FEEDBACK_APPLIED) feedback_apply(element, feedback_index(element));
      end else begin
        feedback_open_low.push_back(low);
        feedback_open_high.push_back(high);
      end
      return low;
    endfunction

    // compressor side of an applied element

    static function bit serial_before(bit [15:0] a, bit [15:0] b);
      return 16'(b - a) < 16'h8000;
    endfunction

    // an ACK of this SN confirms the state
    static function bit ack_confirms(compressor_state_t s, bit [15:0] sn);
      return serial_before(s.pending_sn, sn) && serial_before(sn, s.highest_sent);
    endfunction

    // in the current block and past every SN of the previous one
    static function bit ack_rotates(compressor_state_t s, bit [15:0] sn);
      return s.block_count != 0 && serial_before(s.sn_low, sn) && serial_before(sn, s.sn_high) &&
          serial_before(16'(s.sn_high_previous + 16'h1), sn);
    endfunction

    static function bit [15:0] next_after_high(compressor_state_t s);
      return 16'(s.highest_sent + 16'h1);
    endfunction

    // The state after an element, in S0 order among the packets of its context. Counts stale
    // elements and mode changes. Every move down sets the update repeat to L in R as well, so an
    // R context in none is never taken for one that a control insert left.
    function compressor_state_t feedback_step(compressor_state_t s, fb_element_t element,
                                              int loss_window);
      bit any_tag;
      bit mode_changed;
      any_tag = element.kind == FB_STATIC_NACK && element.incarnation == '0;
      if (!any_tag && element.incarnation != s.incarnation) begin
        global_counter[GCNT_FB_IGNORE_STALE]++;
        return s;
      end

      // mode request
      mode_changed = 1'b0;
      if (!any_tag && int'(element.mode) != s.mode) begin
        global_counter[GCNT_MODE_CHANGES]++;
        mode_changed = 1'b1;
        s.mode = int'(element.mode);
        if (s.state == CONTEXT_FULL) s.state = CONTEXT_STATIC;
        s.update_repeat = loss_window;
        s.pending_sn = next_after_high(s);
        s.unacknowledged = 0;
      end
      if (s.mode == MODE_U) return s;

      // kind under the mode now in force
      case (element.kind)
        FB_ACK: begin
          if (!ack_confirms(s, element.sn)) begin
            if (!mode_changed) global_counter[GCNT_FB_IGNORE_STALE]++;
            return s;
          end
          s.state = CONTEXT_FULL;
          s.update_repeat = 0;
          s.pending_sn = element.sn;
          s.unacknowledged = 0;
          if (s.mode == MODE_R) begin
            s.offset_repeat = 0;
            if (ack_rotates(s, element.sn)) rotate_blocks(s);
          end
        end
        FB_NACK: begin
          if (s.state == CONTEXT_FULL) s.state = CONTEXT_STATIC;
          s.update_repeat = loss_window;
          s.pending_sn = next_after_high(s);
          s.unacknowledged = 0;
        end
        default: begin
          s.state = CONTEXT_NONE;
          s.update_repeat = loss_window;
          s.pending_sn = next_after_high(s);
          s.unacknowledged = 0;
        end
      endcase
      return s;
    endfunction

    function void feedback_apply(fb_element_t element, int index);
      profile_t profile;
      profile = profile_of(bank_active, int'(key_table[index][KEY_PROFILE+:3]));
      store_compressor(index, feedback_step(load_compressor(index), element,
                                            profile.loss_window));
    endfunction

    // output FIFO

    // One clock cycle of the output FIFO, enabled or not. An element offered in the cycle enters
    // only if the FIFO held fewer than FB_OUT_DEPTH at its start, and the element taken at a
    // handshake is the oldest one present at the start. False when the model holds none to take.
    function bit feedback_output_cycle(bit offered, fb_element_t element, bit taken,
                                       output fb_element_t sent);
      int held;
      bit found;
      held = output_fifo.size();
      sent = '0;
      found = 1'b0;
      if (taken && held != 0) begin
        sent = output_fifo.pop_front();
        found = 1'b1;
        case (sent.kind)
          FB_ACK: global_counter[GCNT_FB_TX_ACK]++;
          FB_NACK: global_counter[GCNT_FB_TX_NACK]++;
          default: global_counter[GCNT_FB_TX_STATIC_NACK]++;
        endcase
      end
      if (offered) begin
        if (held < int'(FB_OUT_DEPTH)) output_fifo.push_back(element);
        else begin
          global_counter[GCNT_FB_TX_DROP]++;
          irq_status[IRQ_FB_DROP_BIT] = 1'b1;
        end
      end
      return found;
    endfunction

    function int feedback_output_held();
      return output_fifo.size();
    endfunction

    function bit feedback_ignore_address(logic [AXIL_ADDR_W-1:0] address);
      return address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX) ||
          address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NOT_COMP);
    endfunction

    // an ignore count read while decisions are open lies between their two ends
    function void feedback_read_bounds(logic [AXIL_ADDR_W-1:0] address, output int low,
                                       output int high);
      feedback_decision_e counted;
      global_counter_e index;
      index = address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_FB_IGNORE_NO_CTX) ?
          GCNT_FB_IGNORE_NO_CTX : GCNT_FB_IGNORE_NOT_COMP;
      counted = index == GCNT_FB_IGNORE_NO_CTX ? FEEDBACK_NO_CTX : FEEDBACK_NOT_COMP;
      low = int'(global_counter[index]);
      high = low;
      foreach (feedback_open_low[i])
        if (feedback_open_low[i] == counted || feedback_open_high[i] == counted) high++;
    endfunction

    function bit feedback_read_ok(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data);
      int low;
      int high;
      feedback_read_bounds(address, low, high);
      return int'(data) >= low && int'(data) <= high;
    endfunction

    function string feedback_read_range(logic [AXIL_ADDR_W-1:0] address);
      int low;
      int high;
      feedback_read_bounds(address, low, high);
      return $sformatf("%0d to %0d", low, high);
    endfunction
