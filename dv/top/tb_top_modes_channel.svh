  // far-end channel from m_fb_axis back to s_fb_axis for the bidirectional modes
  typedef struct {
    fb_element_t element;
    longint      due;
  } modes_hop_t;

  bit          modes_loop_on = 1'b0;
  bit          modes_element_load = 1'b0;
  bit          modes_loop_cut;
  int unsigned modes_delay_min;
  int unsigned modes_delay_max;
  int unsigned modes_drop_percent;
  int unsigned modes_burst_percent;
  int unsigned modes_burst_max;
  int          modes_burst_left;
  bit          modes_drop_kind[4];
  int          modes_drop_kind_left;
  modes_hop_t  modes_hops[$];

  // the first NACK of every failure run of a context is lost: its SN_ref differs from the one
  // of the NACK before it
  bit          modes_nack_first = 1'b0;
  int          modes_nacks_lost = 0;
  fb_element_t modes_last_nack[int];

  // what the far end saw and did, per element kind
  int          modes_seen[4];
  int          modes_passed[4];
  int          modes_dropped[4];
  fb_element_t modes_log[$];
  bit          modes_keep_log;

  function automatic void modes_channel_clear();
    modes_hops.delete();
    modes_log.delete();
    modes_burst_left = 0;
    modes_seen = '{default: 0};
    modes_passed = '{default: 0};
    modes_dropped = '{default: 0};
  endfunction

  function automatic void modes_channel(int unsigned delay_min, int unsigned delay_max,
                                        int unsigned drop_percent = 0,
                                        int unsigned burst_percent = 0,
                                        int unsigned burst_max = 0);
    modes_loop_on = 1'b1;
    modes_loop_cut = 1'b0;
    modes_delay_min = delay_min;
    modes_delay_max = delay_max < delay_min ? delay_min : delay_max;
    modes_drop_percent = drop_percent;
    modes_burst_percent = burst_percent;
    modes_burst_max = burst_max;
    modes_drop_kind = '{default: 1'b0};
    modes_drop_kind_left = 0;
    modes_keep_log = 1'b1;
  endfunction

  // the next count elements of one kind are lost on the way
  function automatic void modes_drop_next(fb_kind_e kind, int count);
    modes_drop_kind[int'(kind)] = 1'b1;
    modes_drop_kind_left = count;
  endfunction

  function automatic bit modes_lost(fb_element_t element);
    if (modes_loop_cut) return 1'b1;
    if (modes_nack_first && element.kind == FB_NACK) begin
      int cid;
      bit first;
      cid = int'(element.cid);
      first = !modes_last_nack.exists(cid) || modes_last_nack[cid].sn != element.sn ||
          modes_last_nack[cid].incarnation != element.incarnation;
      modes_last_nack[cid] = element;
      if (first) begin
        modes_nacks_lost++;
        return 1'b1;
      end
    end
    if (modes_drop_kind[int'(element.kind)] && modes_drop_kind_left > 0) begin
      modes_drop_kind_left--;
      return 1'b1;
    end
    if (modes_burst_left > 0) begin
      modes_burst_left--;
      return 1'b1;
    end
    if (modes_burst_percent > 0 && rng.chance(modes_burst_percent)) begin
      modes_burst_left = int'(rng.below(modes_burst_max));
      return 1'b1;
    end
    return modes_drop_percent > 0 && rng.chance(modes_drop_percent);
  endfunction

  // Elements keep their order on the link, so a short delay waits behind a long one. The delay
  // is counted in clock cycles because the output FIFO drains while the pipeline is frozen.
  function automatic void modes_carry(fb_element_t element);
    longint due;
    int kind;
    kind = int'(element.kind);
    modes_seen[kind]++;
    if (modes_keep_log) modes_log.push_back(element);
    if (modes_lost(element)) begin
      modes_dropped[kind]++;
      return;
    end
    due = cycle + longint'(modes_delay_min) +
        longint'(rng.below(modes_delay_max - modes_delay_min + 1));
    if (modes_hops.size() != 0 && due < modes_hops[modes_hops.size()-1].due)
      due = modes_hops[modes_hops.size()-1].due;
    modes_hops.push_back('{element, due});
    modes_passed[kind]++;
  endfunction

  // one clock edge of the channel, from the testbench's own tick after the block's outputs are
  // sampled; a reset of the block loses what the link still carries
  function automatic void modes_step();
    if (!rst_n) begin
      modes_hops.delete();
      modes_burst_left = 0;
      return;
    end
    if (modes_element_load && slot_base >= 0 && fb_queue.size() < 4)
      fb_queue.push_back(fb_element(TABLE_LOCATIONS - 1, FB_ACK, FB_MODE_U));
    if (!modes_loop_on) return;
    if (fb_out_tvalid === 1'b1 && fb_out_tready) modes_carry(fb_element_t'(fb_out_tdata));
    while (modes_hops.size() != 0 && modes_hops[0].due <= cycle)
      fb_queue.push_back(modes_hops.pop_front().element);
  endfunction

  function automatic string modes_channel_summary();
    string kinds[4] = '{"ack", "nack", "static-nack", "reserved"};
    string text;
    text = "";
    for (int k = 0; k < 3; k++)
      text = {text, $sformatf(" %s %0d sent %0d looped %0d lost", kinds[k], modes_seen[k],
                              modes_passed[k], modes_dropped[k])};
    return text;
  endfunction
