    // feedback input

    function void feedback_clear();
      feedback_applied = 0;
      feedback_open_low.delete();
      feedback_open_high.delete();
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

    // An element at S0 between two sweep positions of its lookup. It never touches the entry, so
    // nothing but the counts changes.
    function feedback_decision_e feedback_element(fb_element_t element, longint earliest,
                                                  longint latest);
      feedback_decision_e low;
      feedback_decision_e high;
      low  = feedback_decision(element, earliest);
      high = feedback_decision(element, latest);
      if (low == high) feedback_count(low);
      else begin
        feedback_open_low.push_back(low);
        feedback_open_high.push_back(high);
      end
      return low;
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
