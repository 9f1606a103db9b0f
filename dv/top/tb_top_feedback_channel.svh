  // feedback input driver
  fb_element_t fb_queue[$];
  int unsigned fb_interval;
  int          fb_idle;
  bit          fb_hold;

  // an accepted element on its way to S0
  // An element reaches the head of the FIFO in the cycle after its handshake and may take a slot
  // from its second cycle there, so its earliest S0 is the enabled cycle after the first enabled
  // cycle that is two cycles past the handshake. The input FIFO runs while the pipeline is frozen.
  typedef struct {
    fb_element_t element;
    longint      accept_cycle;
    longint      accept_edge;
    longint      eligible;
    int          serial;
  } fb_accepted_t;

  // what became of one element, by acceptance serial
  typedef struct {
    fb_element_t        element;
    longint             accept_cycle;
    longint             earliest;
    longint             latest;
    feedback_decision_e decision;
    bit                 entered;
  } fb_record_t;

  fb_accepted_t fb_waiting[$];
  fb_record_t   fb_records[$];
  int           fb_offered;
  int           fb_accepted;
  int           fb_reserved;
  int           fb_entered;
  int           fb_unexplained;
  bit           fb_strict;
  longint       fb_packet_cycle;
  longint       fb_ready_low;
  longint       fb_out_seen;
  longint       fb_last_accept;

  // one cycle of the input handshake, kept while a test asks for it
  typedef struct {
    longint cycle;
    bit     pipe_en;
    bit     ready;
    bit     taken;
    bit     reserved;
  } fb_trace_t;

  bit        fb_trace_on;
  fb_trace_t fb_trace[$];

  // S0 residues (mod 64) of the two maintenance slots, where a test has found them
  int        fb_maintenance_residue[2];

  // +trace_feedback: every element as it is placed in S0
  bit        fb_trace_entries;

  // far-end loop from m_fb_axis back to s_fb_axis, with a delay in enabled cycles and losses
  typedef struct {
    fb_element_t element;
    longint      due;
  } fb_loop_t;

  // elements the model's decompressor offers to the output FIFO, by the enabled cycle of S26
  localparam longint FB_OFFER_STAGE = 26;

  typedef struct {
    fb_element_t element;
    longint      due;
  } fb_offer_t;

  fb_offer_t   fb_offers[$];
  longint      fb_out_taken;
  int          fb_out_mismatches;

  bit          fb_loop_on;
  int unsigned fb_loop_delay_min;
  int unsigned fb_loop_delay_max;
  int unsigned fb_loop_drop_percent;
  fb_loop_t    fb_loop[$];
  int          fb_loop_sent;
  int          fb_loop_dropped;

  // the block's counts start again at reset, and so do these
  function automatic void feedback_clear_run();
    fb_queue.delete();
    fb_waiting.delete();
    fb_records.delete();
    fb_idle = 0;
    fb_hold = 1'b0;
    fb_packet_cycle = -1;
    fb_offered = 0;
    fb_accepted = 0;
    fb_reserved = 0;
    fb_entered = 0;
    fb_unexplained = 0;
    fb_ready_low = 0;
    fb_last_accept = -1;
    fb_loop.delete();
    fb_offers.delete();
  endfunction

  function automatic void feedback_init();
    fb_in_tvalid = 1'b0;
    fb_in_tdata = '0;
    fb_out_tready = 1'b1;
    fb_interval = 0;
    fb_strict = 1'b0;
    fb_out_seen = 0;
    fb_out_taken = 0;
    fb_out_mismatches = 0;
    fb_trace_on = 1'b0;
    fb_trace_entries = $test$plusargs("trace_feedback") != 0;
    fb_maintenance_residue = '{-1, -1};
    fb_loop_on = 1'b0;
    fb_loop_delay_min = 0;
    fb_loop_delay_max = 0;
    fb_loop_drop_percent = 0;
    fb_loop_sent = 0;
    fb_loop_dropped = 0;
    feedback_clear_run();
  endfunction

  function automatic fb_element_t fb_element(int unsigned id, fb_kind_e kind, fb_mode_e mode);
    fb_element_t element;
    element = '0;
    element.reserved = 16'(rng.next());
    element.carrier = CARRIER_W'(rng.next());
    element.sn = 16'(rng.next());
    element.incarnation = FB_INCARNATION_W'(rng.next());
    element.cid = ctx_id_t'(id);
    element.kind = kind;
    element.mode = mode;
    return element;
  endfunction

  // Elements that entered S0 between the last packet and this one, oldest first. The k-th of n
  // such entries lies between the (k)th cycle after the last packet and the (n - k + 1)th cycle
  // before this one, so its lookup decision is known to that range.
  function automatic void feedback_entries(int count, longint now);
    for (int k = 1; k <= count; k++) begin
      fb_accepted_t entry;
      longint earliest;
      longint latest;
      if (fb_waiting.size() == 0) begin
        fb_unexplained++;
        if (fb_strict)
          fail($sformatf("an entry into S0 before the packet at %0d with no element waiting", now));
        continue;
      end
      entry = fb_waiting.pop_front();
      earliest = fb_packet_cycle >= 0 ? fb_packet_cycle + longint'(k) : entry.accept_cycle + 1;
      if (earliest < earliest_entry(entry)) earliest = earliest_entry(entry);
      latest = now - longint'(count - k + 1);
      if (latest < earliest) begin
        if (fb_strict)
          fail($sformatf("element %0d accepted at %0d entered S0 before the packet at %0d too soon",
                         entry.serial, entry.accept_cycle, now));
        latest = earliest;
      end
      feedback_decide(entry, earliest, latest);
      if (fb_trace_entries)
        $display("TRACE element %0d accepted %0d at S0 %0d to %0d, %0d of %0d before the packet at %0d",
                 entry.serial, entry.accept_cycle, earliest, latest, k, count, now);
    end
    fb_packet_cycle = now;
  endfunction

  function automatic longint earliest_entry(fb_accepted_t entry);
    return entry.eligible >= 0 ? entry.eligible : entry.accept_cycle + 1;
  endfunction

  function automatic void feedback_decide(fb_accepted_t entry, longint earliest, longint latest);
    fb_record_t record;
    record = fb_records[entry.serial];
    record.earliest = earliest;
    record.latest = latest;
    record.entered = 1'b1;
    model.s0_cycle = earliest;
    record.decision = model.feedback_element(entry.element,
                                             sweep_at(earliest + longint'(LOOKUP_STAGE)),
                                             sweep_at(latest + longint'(LOOKUP_STAGE)));
    fb_records[entry.serial] = record;
    fb_entered++;
  endfunction

  // s_fb_axis: every handshake is counted by the model, and tready never depends on tvalid
  task automatic observe_feedback();
    bit reserved;
    reserved = 1'b0;
    if (fb_in_tvalid && fb_in_tready) begin
      fb_element_t element;
      fb_record_t record;
      element = fb_element_t'(fb_in_tdata);
      record.element = element;
      record.accept_cycle = enabled_cycle;
      record.earliest = -1;
      record.latest = -1;
      record.decision = FEEDBACK_APPLIED;
      record.entered = 1'b0;
      fb_accepted++;
      fb_last_accept = cycle;
      if (model.feedback_accept(element)) begin
        fb_waiting.push_back('{element, enabled_cycle, cycle, -1, fb_records.size()});
      end else begin
        fb_reserved++;
        reserved = 1'b1;
        record.entered = 1'b1;
      end
      fb_records.push_back(record);
    end
    if (probe_pipe_en)
      foreach (fb_waiting[i])
        if (fb_waiting[i].eligible < 0 && cycle >= fb_waiting[i].accept_edge + 2)
          fb_waiting[i].eligible = enabled_cycle + 1;
    if (fb_trace_on)
      fb_trace.push_back('{cycle, probe_pipe_en, fb_in_tready, fb_in_tvalid && fb_in_tready,
                           reserved});
    if (!fb_in_tready) fb_ready_low++;
    observe_feedback_output();
    if (fb_loop_on && fb_out_tvalid === 1'b1 && fb_out_tready) loop_feedback(fb_out_tdata);
    while (fb_loop.size() != 0 && fb_loop[0].due <= enabled_cycle)
      fb_queue.push_back(fb_loop.pop_front().element);
  endtask

  function automatic void feedback_offer(pmap_expect outcome, longint admit_cycle);
    if (outcome.feedback_valid)
      fb_offers.push_back('{outcome.feedback, admit_cycle + FB_OFFER_STAGE});
  endfunction

  // m_fb_axis against the model's output FIFO, which fills in enabled cycles and drains in every
  // cycle
  task automatic observe_feedback_output();
    fb_element_t element;
    fb_element_t sent;
    bit offered;
    bit taken;
    int held;
    offered = 1'b0;
    element = '0;
    while (fb_offers.size() != 0 && fb_offers[0].due < enabled_cycle) void'(fb_offers.pop_front());
    if (probe_pipe_en && fb_offers.size() != 0 && fb_offers[0].due == enabled_cycle) begin
      element = fb_offers.pop_front().element;
      offered = 1'b1;
    end
    held = model.feedback_output_held();
    if ((fb_out_tvalid === 1'b1) != (held != 0) ||
        (held != 0 && fb_out_tdata !== FB_W'(model.output_fifo[0]))) begin
      fb_out_mismatches++;
      if (fb_out_mismatches <= 3)
        fail($sformatf("m_fb_axis_tvalid %b tdata %016h, the model holds %0d elements, the oldest %016h",
                       fb_out_tvalid, fb_out_tdata, held,
                       held != 0 ? FB_W'(model.output_fifo[0]) : FB_W'(0)));
    end
    taken = fb_out_tvalid === 1'b1 && fb_out_tready;
    if (fb_out_tvalid === 1'b1) fb_out_seen++;
    if (taken) fb_out_taken++;
    void'(model.feedback_output_cycle(offered, element, taken && held != 0, sent));
  endtask

  // the loop keeps its order, so a shorter delay waits behind a longer one
  function automatic void loop_feedback(fb_element_t element);
    longint due;
    if (rng.chance(fb_loop_drop_percent)) begin
      fb_loop_dropped++;
      return;
    end
    due = enabled_cycle + longint'(fb_loop_delay_min) +
        longint'(rng.below(fb_loop_delay_max - fb_loop_delay_min + 1));
    if (fb_loop.size() != 0 && due < fb_loop[fb_loop.size()-1].due)
      due = fb_loop[fb_loop.size()-1].due;
    fb_loop.push_back('{element, due});
    fb_loop_sent++;
  endfunction

  task automatic drive_feedback(bit accepted);
    if (fb_in_tvalid && !accepted) return;
    if (fb_idle > 0) begin
      fb_idle--;
      fb_in_tvalid <= 1'b0;
      return;
    end
    // an idle channel draws nothing from the shared generator, so other tests keep their streams
    if (fb_hold || fb_queue.size() == 0) begin
      fb_in_tvalid <= 1'b0;
      return;
    end
    fb_in_tvalid <= 1'b1;
    fb_in_tdata <= FB_W'(fb_queue.pop_front());
    fb_offered++;
    fb_idle = int'(fb_interval);
  endtask

  // Every element still waiting must have passed its lookup once the input FIFO could have
  // drained at the guaranteed one slot in 32, so those left are taken to have entered S0 in order
  // after the last packet. A later packet's tag gap counts them as already placed.
  localparam int unsigned FB_SLOT_SPACING = 32;

  task automatic feedback_settle();
    longint limit;
    longint after;
    int count;
    while ((fb_queue.size() != 0 || fb_loop.size() != 0 || fb_in_tvalid) && !finished)
      @(posedge clk);
    limit = enabled_cycle + longint'((FB_IN_DEPTH + 2) * FB_SLOT_SPACING + PIPE_DEPTH);
    while (enabled_cycle < limit && !finished) @(posedge clk);
    count = fb_waiting.size();
    after = fb_packet_cycle;
    for (int k = 1; k <= count; k++) begin
      fb_accepted_t entry;
      longint earliest;
      entry = fb_waiting.pop_front();
      earliest = earliest_entry(entry);
      if (after >= 0 && earliest < after + longint'(k)) earliest = after + longint'(k);
      feedback_decide(entry, earliest,
                      enabled_cycle - 1 - longint'(LOOKUP_STAGE) - longint'(count - k));
    end
    operations_unadmitted += count;
  endtask

  // every accepted element counted once at acceptance and once at its lookup, and the elements
  // sent, dropped, stale or changing a mode as the model gives them
  task automatic feedback_scoreboard();
    logic [31:0] value[GLOBAL_COUNTERS];
    int received;
    int ignored;
    feedback_settle();
    for (int i = int'(GCNT_FB_RX_ACK); i <= int'(GCNT_MODE_CHANGES); i++)
      read_global_counter(global_counter_e'(i), value[i]);
    received = int'(value[GCNT_FB_RX_ACK] + value[GCNT_FB_RX_NACK] +
                    value[GCNT_FB_RX_STATIC_NACK]);
    ignored = int'(value[GCNT_FB_IGNORE_NO_CTX] + value[GCNT_FB_IGNORE_NOT_COMP]);
    check(received + int'(value[GCNT_FB_IGNORE_RESERVED]) == fb_accepted,
          $sformatf("%0d elements accepted, counted %0d received and %0d reserved", fb_accepted,
                    received, value[GCNT_FB_IGNORE_RESERVED]));
    check(fb_entered == received && fb_waiting.size() == 0,
          $sformatf("%0d elements received, %0d placed at S0, %0d still waiting", received,
                    fb_entered, fb_waiting.size()));
    check(received - ignored >= model.feedback_applied &&
          received - ignored <= model.feedback_applied + model.feedback_open_low.size(),
          $sformatf("%0d received, %0d ignored, %0d applied by the model, %0d open", received,
                    ignored, model.feedback_applied, model.feedback_open_low.size()));
    for (int i = int'(GCNT_FB_IGNORE_STALE); i <= int'(GCNT_MODE_CHANGES); i++)
      if (i != int'(GCNT_FB_IGNORE_RESERVED))
        check(value[i] == model.global_counter[i],
              $sformatf("global counter %0d reads %0d, the model gives %0d", i, value[i],
                        model.global_counter[i]));
    check(fb_out_mismatches == 0, $sformatf("m_fb_axis differed from the model in %0d cycles",
                                            fb_out_mismatches));
    if (fb_strict)
      check(fb_unexplained == 0, $sformatf("%0d entries into S0 explained by no element",
                                           fb_unexplained));
    $display("INFO feedback: %0d offered, %0d accepted (%0d reserved), %0d received, %0d applied, %0d no context, %0d not compression, %0d stale, %0d open, %0d cycles with s_fb_axis_tready low, %0d sent",
             fb_offered, fb_accepted, fb_reserved, received, model.feedback_applied,
             value[GCNT_FB_IGNORE_NO_CTX], value[GCNT_FB_IGNORE_NOT_COMP],
             value[GCNT_FB_IGNORE_STALE], model.feedback_open_low.size(), fb_ready_low,
             fb_out_taken);
  endtask
