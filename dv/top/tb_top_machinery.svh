  import pmap_top_tb_pkg::*;

  // the testbench keeps its own state in blocking assignments on the clock
  /* verilator lint_off BLKSEQ */

  // run state
  pmap_context_model model;
  pmap_random rng;
  string      test_name;
  string      case_folder;
  string      egress_path;
  int         egress_file;
  int         egress_frames;
  int         egress_every;
  int         egress_considered;
  bit         egress_keep_bytes;
  int unsigned seed;
  int         errors;
  int         message_limit;
  int         checks;
  int         gap_checks;
  longint     cycle;
  longint     enabled_cycle;
  logic [TOD_W-1:0] tod_during;
  longint     tod_shift;
  longint     watchdog_limit;
  bit         finished;

  // ingress drivers
  pmap_frame   tx_queue[PORTS][$];
  pmap_frame   tx_frame[PORTS];
  int          tx_beat[PORTS];
  int          tx_idle[PORTS];
  bit          tx_enable[PORTS];
  int unsigned tx_gap_percent[PORTS];
  int unsigned tx_gap_max[PORTS];
  pmap_frame   admit_pending[PORTS][$];
  int          frames_accepted[PORTS];
  int          serial;

  // egress sinks
  int unsigned sink_ready_percent[PORTS];
  int unsigned sink_burst[PORTS];
  int          sink_hold[PORTS];
  int          sink_stall[PORTS];
  bit          sink_strict[PORTS];
  pmap_flight  egress_queue[PORTS][$];
  int          frames_received[PORTS];

  // scoreboard
  pmap_flight  in_flight[int];
  pmap_flight  admitted[PORTS][$];
  pmap_flight  ambiguous_log[$];
  int          frames_admitted[PORTS];
  int          frames_dropped[PORTS];
  bit          commit_window;
  bit          commit_new_seen;
  bit          commit_crc_only;
  int          settled_bank[int];
  int          egress_bank_written[PORTS];
  longint      commit_write_cycle;
  longint      irq_rise_cycle;
  longint      irq_fall_cycle;
  bit          irq_previous;

  // control port master
  typedef struct {
    bit          write;
    logic [AXIL_ADDR_W-1:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } axil_request_t;

  typedef enum int {
    AXIL_IDLE,
    AXIL_WRITE,
    AXIL_WRITE_RESPONSE,
    AXIL_READ,
    AXIL_READ_RESPONSE
  } axil_state_e;

  axil_request_t axil_queue[$];
  axil_request_t axil_current;
  axil_state_e   axil_state;
  bit            axil_address_done;
  bit            axil_data_done;
  int            axil_completed;
  logic [1:0]    axil_result_resp;
  logic [31:0]   axil_result_data;
  longint        axil_result_cycle;
  longint        axil_accept_cycle;
  longint        axil_execute_enabled;
  longint        axil_sample_enabled;
  bit            axil_execute_fresh;
  bit            axil_sample_fresh;
  longint        axil_started;

  // tag of the last packet at S0; a tag skipped since is a maintenance operation or a feedback
  // element, unless it belongs to one already placed when a done bit was read or the elements
  // settled
  bit            admit_tag_known;
  tag_t          admit_tag_last;
  int            operations_unadmitted;

  // sweep position in enabled cycle sweep_base_cycle, counted from epoch 0 and pointer 0
  localparam int unsigned LOOKUP_STAGE = 19;
  localparam int unsigned CTX_STATUS_DONE_BIT = 1;
  bit            sweep_known;
  longint        sweep_base;
  longint        sweep_base_cycle;
  int            release_edges;

  `include "tb_top_feedback_channel.svh"

  // outcome each case file is built for, on the parsing carriers
  reason_e     case_reason[string];

  // reporting
  function automatic void fail(string message);
    errors++;
    if (errors <= message_limit)
      $display("ERROR %s cycle %0d enabled %0d: %s", test_name, cycle, enabled_cycle, message);
    else if (errors == message_limit + 1)
      $display("ERROR %s: further errors are counted only", test_name);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void report_and_finish();
    string summary;
    if (finished) return;
    finished = 1'b1;
    if (egress_file != 0) begin
      $fwrite(egress_file, "# frames %0d\n", egress_frames);
      $fclose(egress_file);
      egress_file = 0;
    end
    checks += gap_checks;
    summary = $sformatf("frames in %0d/%0d out %0d/%0d dropped %0d/%0d", frames_admitted[0],
                        frames_admitted[1], frames_received[0], frames_received[1],
                        frames_dropped[0], frames_dropped[1]);
    if (errors == 0 && checks > 0)
      $display("PASS %s seed %0d: %0d checks (%0d egress gaps), %0d cycles, %s", test_name, seed,
               checks, gap_checks, cycle, summary);
    else
      $display("FAIL %s seed %0d: %0d errors in %0d checks, %0d cycles", test_name, seed, errors,
               checks, cycle);
    $finish;
  endfunction

  // run state reset, with the block
  function automatic void clear_run_state();
    for (int p = 0; p < PORTS; p++) begin
      tx_queue[p].delete();
      tx_frame[p] = null;
      tx_beat[p] = 0;
      tx_idle[p] = 0;
      admit_pending[p].delete();
      admitted[p].delete();
      egress_queue[p].delete();
      sink_hold[p] = 0;
      sink_stall[p] = 0;
    end
    in_flight.delete();
    ambiguous_log.delete();
    commit_window = 1'b0;
    commit_new_seen = 1'b0;
    axil_queue.delete();
    axil_state = AXIL_IDLE;
    feedback_clear_run();

    // every caller has just asserted reset, which loses the writes still short of S25
    model.lose_writes(enabled_cycle);
  endfunction

  // ingress: accepted beats and the header window
  task automatic observe_ingress(int port);
    pmap_frame frame;
    if (!(ingress_tvalid[port] && ingress_tready[port])) return;
    frame = tx_frame[port];
    if (!probe_pipe_en) fail($sformatf("port %0d accepted a beat with pipe_en low", port));
    if (frame == null) begin
      fail($sformatf("port %0d handshake without a frame", port));
      return;
    end
    if (tx_beat[port] == 0) begin
      check(admit_pending[port].size() <= 1,
            $sformatf("port %0d took the first beat of %s with two headers waiting", port,
                      frame.name()));
      admit_pending[port].push_back(frame);
    end
    frame.beat_cycle.push_back(enabled_cycle);
    tx_beat[port]++;
    if (tx_beat[port] == frame.beats()) begin
      tx_frame[port] = null;
      frames_accepted[port]++;
    end
  endtask

  task automatic drive_ingress(int port, bit accepted);
    beat_t beat;
    if (ingress_tvalid[port] && !accepted) return;

    if (tx_frame[port] == null || (accepted && tx_beat[port] == 0)) begin
      if (tx_frame[port] == null) begin
        if (!tx_enable[port] || tx_queue[port].size() == 0) begin
          ingress_tvalid[port] <= 1'b0;
          return;
        end
        tx_frame[port] = tx_queue[port].pop_front();
        tx_frame[port].serial = serial++;
        tx_frame[port].tod_stamp = {rng.next(), rng.next()};
        tx_beat[port] = 0;
        tx_idle[port] = int'(tx_frame[port].gap);
      end
    end

    if (tx_idle[port] > 0) begin
      tx_idle[port]--;
      ingress_tvalid[port] <= 1'b0;
      return;
    end
    if (tx_beat[port] > 0 && tx_gap_percent[port] > 0 && rng.chance(tx_gap_percent[port])) begin
      tx_idle[port] = int'(rng.below(tx_gap_max[port]));
      ingress_tvalid[port] <= 1'b0;
      return;
    end

    beat = tx_frame[port].beat(tx_beat[port]);
    ingress_tvalid[port] <= 1'b1;
    ingress_tdata[port] <= beat.data;
    ingress_tkeep[port] <= beat.keep;
    ingress_tlast[port] <= beat.last;
    ingress_tuser[port] <= tx_frame[port].user();
  endtask

  // +trace_keys: every admission with the model's prediction and its key table after it, and
  // every read of GCNT_TIMEOUTS
  bit trace_keys = 1'b0;

  function automatic void trace_admission(pmap_frame frame, pmap_expect outcome);
    string keys;
    keys = "";
    for (int i = 0; i < int'(CONTEXTS); i++)
      keys = {keys, $sformatf(" %0d:%0b/%0d", i, model.key_table[i][pmap_model_fields_pkg::KEY_VALID],
                              model.key_table[i][pmap_model_fields_pkg::KEY_EXPIRY+:
                                                 pmap_model_fields_pkg::EPOCH_BITS])};
    $display("TRACE S0 %0d S19 epoch %0d pointer %0d %s ctx %0h learned %0b %s keys%s",
             enabled_cycle, model.sweep_epoch, model.sweep_pointer, frame.name(),
             outcome.meta.ctx_id, outcome.learned, outcome.meta.reason.name(), keys);
  endfunction

  // admission at S0
  task automatic observe_admission();
    int port;
    pmap_frame frame;
    pmap_flight flight;
    int window;
    int held;
    if (!(probe_pipe_en && probe_admit_valid)) return;
    port = int'(probe_admit_port);
    if (admit_pending[port].size() == 0) begin
      fail($sformatf("admission on port %0d tag %0d with no frame in its header window", port,
                     probe_admit_tag));
      return;
    end
    frame = admit_pending[port].pop_front();
    frame.admit_cycle = enabled_cycle;
    frame.tag = probe_admit_tag;
    frame.tod_sample = tod_during;

    // the window completes at least two cycles before S0 and never holds a fourth beat
    window = frame.beats() < WINDOW_BEATS ? frame.beats() : WINDOW_BEATS;
    held = 0;
    foreach (frame.beat_cycle[i]) if (frame.beat_cycle[i] <= enabled_cycle - 2) held++;
    check(held >= window && held <= WINDOW_BEATS,
          $sformatf("%s at S0 with %0d beats accepted two cycles before, expected %0d", frame.name(),
                    held, window));
    if (admit_pending[port].size() != 0)
      check(admit_pending[port][0].beat_cycle[0] >= enabled_cycle - 1,
            $sformatf("%s took its first beat before the slot of %s", admit_pending[port][0].name(),
                      frame.name()));

    flight = new(frame);
    flight.admit_cycle = enabled_cycle;
    flight.tag = probe_admit_tag;

    // the other port's header complete two cycles ago and still waiting
    if (admit_pending[1-port].size() != 0) begin
      pmap_frame waiting;
      int needed;
      waiting = admit_pending[1-port][0];
      needed = waiting.beats() < WINDOW_BEATS ? waiting.beats() : WINDOW_BEATS;
      flight.other_waiting = waiting.beat_cycle.size() >= needed &&
          waiting.beat_cycle[needed-1] < enabled_cycle - 2;
    end
    // context state follows the old bank, so the new bank's prediction is a trial that is undone
    flight.old_bank = model.bank_active;

    if (sweep_known) model.sweep_to(sweep_at(enabled_cycle + longint'(LOOKUP_STAGE)));

    // Tags skipped since the last packet are maintenance operations and feedback elements. A
    // pending control operation is taken to come first, so a test keeps the two apart.
    begin
      int skipped;
      skipped = int'(tag_t'(probe_admit_tag - admit_tag_last - tag_t'(1) -
                            tag_t'(operations_unadmitted)));
      if (!admit_tag_known)
        skipped = fb_waiting.size() != 0 ?
            int'(tag_t'(probe_admit_tag - tag_t'(operations_unadmitted))) : 0;
      if (skipped != 0 && model.operation_pending != 0) begin
        model.run_pending_operation();
        skipped--;
      end
      feedback_entries(skipped, enabled_cycle);
    end
    admit_tag_known = 1'b1;
    admit_tag_last  = probe_admit_tag;
    operations_unadmitted = 0;
    model.s0_cycle = enabled_cycle;
    if (commit_window) begin
      pmap_expect other;
      model.trial_begin();
      other = model.predict(frame, 1 - model.bank_active);
      model.trial_undo();
      flight.candidates.push_back(model.predict(frame, model.bank_active));
      if (!other.same_outcome(flight.candidates[0])) begin
        flight.candidates.push_back(other);
        flight.ambiguous = 1'b1;
      end
    end else begin
      flight.candidates.push_back(model.predict(frame, model.bank_active));
    end
    model.count_admission(frame);
    feedback_offer(flight.candidates[0], enabled_cycle);
    if (trace_keys) trace_admission(frame, flight.candidates[0]);
    frames_admitted[port]++;
    if (case_reason.exists(frame.case_name) && case_carrier_parses(frame.carrier))
      check(flight.candidates[0].meta.reason == case_reason[frame.case_name],
            $sformatf("model gives %s reason %s, the case is built for %s", frame.name(),
                      flight.candidates[0].meta.reason.name(), case_reason[frame.case_name].name()));

    if (in_flight.exists(int'(probe_admit_tag)))
      fail($sformatf("tag %0d admitted again while in flight", probe_admit_tag));
    in_flight[int'(probe_admit_tag)] = flight;
    admitted[port].push_back(flight);
  endtask

  // release at S48: latency, drop and the outcome
  task automatic observe_release();
    pmap_flight flight;
    pmap_expect matching[$];
    if (!(probe_pipe_en && probe_release_valid)) return;
    if (!in_flight.exists(int'(probe_release_tag))) begin
      fail($sformatf("release of tag %0d that is not in flight", probe_release_tag));
      return;
    end
    flight = in_flight[int'(probe_release_tag)];
    in_flight.delete(int'(probe_release_tag));
    flight.release_cycle = enabled_cycle;

    check(int'(probe_release_port) == int'(flight.frame.port),
          $sformatf("%s released on port %0d", flight.frame.name(), probe_release_port));
    check(enabled_cycle - flight.admit_cycle == longint'(PIPE_DEPTH),
          $sformatf("%s released %0d enabled cycles after admission", flight.frame.name(),
                    enabled_cycle - flight.admit_cycle));

    foreach (flight.candidates[i])
      if (flight.candidates[i].drop == probe_release_drop) matching.push_back(flight.candidates[i]);
    if (matching.size() == 0) begin
      fail($sformatf("%s release drop %0b, expected %s", flight.frame.name(), probe_release_drop,
                     flight.candidates[0].describe()));
      matching.push_back(flight.candidates[0]);
      flight.unchecked = 1'b1;
    end
    if (matching.size() == 1 || matching[0].same_outcome(matching[1])) begin
      settle(flight, matching[0]);
    end else begin
      flight.candidates = matching;
    end

    if (probe_release_drop) begin
      frames_dropped[flight.frame.port]++;
    end else begin
      flight.expected_cycle = enabled_cycle;
      egress_queue[flight.frame.port].push_back(flight);
    end
  endtask

  // an outcome is settled once the release or the first beat tells the bank apart
  function automatic void settle(pmap_flight flight, pmap_expect outcome);
    flight.chosen = outcome;
    settled_bank[flight.frame.serial] = outcome.bank;
    if (!outcome.supported)
      fail($sformatf("%s is a flow the model does not predict (%s)", flight.frame.name(),
                     outcome.unsupported_reason));
    model.count_release(outcome);
    // a commit of CRC registers alone leaves the compressor's state update as it was
    if (flight.ambiguous && outcome.bank != flight.old_bank &&
        !(commit_crc_only && outcome.meta.mode == MODE_COMPRESS) &&
        (outcome.state_written || flight.candidates[0].state_written))
      fail({flight.frame.name(), " used the new bank in a commit and wrote context state, ",
            "which the model applied from the old bank"});
    if (flight.ambiguous) begin
      ambiguous_log.push_back(flight);
      if (outcome.bank != flight.old_bank) commit_new_seen = 1'b1;
      else if (commit_new_seen)
        fail($sformatf("%s used the old bank after a younger frame used the new one",
                       flight.frame.name()));
    end
  endfunction

  // egress beats against the model
  task automatic observe_egress(int port);
    pmap_flight flight;
    pmap_expect outcome;
    meta_t meta;
    bit last_expected;
    int source;
    longint ready;
    if (!(egress_tvalid[port] && egress_tready[port])) return;
    if (egress_queue[port].size() == 0) begin
      fail($sformatf("port %0d egress beat with no frame expected", port));
      return;
    end
    flight = egress_queue[port][0];
    meta = egress_tuser[port].meta;

    // the first beat tells banks apart whose metadata agree, as CRC registers alone do
    if (flight.chosen == null) begin
      foreach (flight.candidates[i]) begin
        meta_t want;
        want = flight.candidates[i].meta;
        if ({want[31:30], want[28:0]} == {meta[31:30], meta[28:0]} &&
            first_beat_matches(flight.candidates[i], port)) begin
          settle(flight, flight.candidates[i]);
          break;
        end
      end
      if (flight.chosen == null) settle(flight, flight.candidates[0]);
    end
    outcome = flight.chosen;
    last_expected = (flight.out_beats == outcome.beats() - 1);

    // a frame already reported at its release is only drained
    if (flight.unchecked) begin
      flight.out_beats++;
      if (egress_tlast[port]) begin
        void'(egress_queue[port].pop_front());
        frames_received[port]++;
      end
      return;
    end

    // data, keep, last and sideband
    if (!flight.data_reported) begin
      string problem;
      problem = "";
      for (int b = 0; b < BEAT_BYTES; b++) begin
        int position;
        bit keep;
        position = flight.out_beats * BEAT_BYTES + b;
        keep = position < outcome.data.size();
        if (egress_tkeep[port][b] != keep) begin
          problem = $sformatf("tkeep %h", egress_tkeep[port]);
          break;
        end
        if (keep && egress_tdata[port][8*b+:8] != outcome.data[position]) begin
          problem = $sformatf("byte %0d is %02h, expected %02h", position,
                              egress_tdata[port][8*b+:8], outcome.data[position]);
          break;
        end
      end
      if (problem == "" && egress_tlast[port] != last_expected)
        problem = $sformatf("tlast %0b on beat %0d of %0d", egress_tlast[port], flight.out_beats,
                            outcome.beats());
      if (problem == "" && egress_tuser[port].user != flight.frame.user())
        problem = $sformatf("tuser %h, expected %h", egress_tuser[port].user, flight.frame.user());
      if (problem == "" && {meta[31:30], meta[28:0]} !=
          {outcome.meta[31:30], outcome.meta[28:0]})
        problem = $sformatf("meta %08h, expected %08h:%s (%s)", meta, outcome.meta,
                            meta_difference(outcome.meta, meta), outcome.describe());
      if (problem == "" && meta.length_mismatch != (last_expected && outcome.meta.length_mismatch))
        problem = $sformatf("length_mismatch %0b on beat %0d", meta.length_mismatch,
                            flight.out_beats);
      checks++;
      if (problem != "") begin
        flight.data_reported = 1'b1;
        fail($sformatf("%s egress beat %0d: %s", flight.frame.name(), flight.out_beats, problem));
      end
    end

    // timing, where the sink never held the port off
    if (sink_strict[port] && !flight.timing_reported) begin
      if (flight.out_beats > 0) begin
        source = outcome.source_beat(flight.out_beats);
        ready = source < 0 ? 0 : flight.frame.beat_cycle[source] + longint'(PRESENT_DELAY);
        flight.expected_cycle = flight.expected_cycle + 1 > ready ? flight.expected_cycle + 1 : ready;
      end
      checks++;
      if (!probe_pipe_en || enabled_cycle != flight.expected_cycle) begin
        flight.timing_reported = 1'b1;
        fail($sformatf("%s egress beat %0d in enabled cycle %0d (pipe_en %0b), expected %0d",
                       flight.frame.name(), flight.out_beats, enabled_cycle, probe_pipe_en,
                       flight.expected_cycle));
      end
    end

    for (int b = 0; b < BEAT_BYTES; b++)
      if (egress_tkeep[port][b]) flight.seen.push_back(egress_tdata[port][8*b+:8]);
    flight.last_meta = meta;
    flight.out_cycle.push_back(enabled_cycle);
    flight.out_beats++;

    if (egress_tlast[port] || flight.out_beats > outcome.beats()) begin
      if (flight.out_beats != outcome.beats() && !flight.data_reported)
        fail($sformatf("%s left in %0d beats, expected %0d", flight.frame.name(),
                       flight.out_beats, outcome.beats()));
      void'(egress_queue[port].pop_front());
      frames_received[port]++;
      flight.delivered = flight.out_beats == outcome.beats();
      if (sink_strict[port]) check_gaps(flight);
      if (flight.data_reported) print_case(flight);
      write_egress(flight);
      if (!egress_keep_bytes) begin
        flight.seen.delete();
        outcome.data.delete();
      end
    end
  endtask

  function automatic bit first_beat_matches(pmap_expect outcome, int port);
    for (int b = 0; b < BEAT_BYTES && b < outcome.data.size(); b++)
      if (!egress_tkeep[port][b] || egress_tdata[port][8*b+:8] != outcome.data[b]) return 1'b0;
    return 1'b1;
  endfunction

  // metadata fields that differ, as seen (expected)
  function automatic string meta_difference(meta_t want, meta_t seen);
    string text;
    text = "";
    if (seen.ctx_id != want.ctx_id)
      text = {text, $sformatf(" ctx_id %0h (%0h)", seen.ctx_id, want.ctx_id)};
    if (seen.ctx_valid != want.ctx_valid)
      text = {text, $sformatf(" ctx_valid %0b (%0b)", seen.ctx_valid, want.ctx_valid)};
    if (seen.format != want.format)
      text = {text, $sformatf(" format %0d (%0d)", seen.format, want.format)};
    if (seen.crc_outcome != want.crc_outcome)
      text = {text, $sformatf(" crc_outcome %s (%s)", seen.crc_outcome.name(),
                              want.crc_outcome.name())};
    if (seen.reason != want.reason)
      text = {text, $sformatf(" reason %s (%s)", seen.reason.name(), want.reason.name())};
    if (seen.mode != want.mode)
      text = {text, $sformatf(" mode %s (%s)", seen.mode.name(), want.mode.name())};
    if (seen.reserved != want.reserved)
      text = {text, $sformatf(" reserved %0d (%0d)", seen.reserved, want.reserved)};
    return text;
  endfunction

  function automatic string bytes_hex(byte unsigned data[$], int limit);
    string text;
    text = "";
    for (int i = 0; i < data.size() && i < limit; i++) text = {text, $sformatf("%02h", data[i])};
    if (data.size() > limit) text = {text, "..."};
    return text;
  endfunction

  // a mismatched frame as a short case: ingress, expected and seen egress, headers only
  localparam int unsigned CASE_BYTES = 96;

  function automatic void print_case(pmap_flight flight);
    byte unsigned frame_data[$];
    byte unsigned expected[$];
    if (errors > message_limit) return;
    frame_data = flight.frame.data;
    expected = flight.chosen.data;
    $display("CASE %s tod %h: frame %s", flight.frame.name(), flight.frame.tod_sample,
             bytes_hex(frame_data, CASE_BYTES));
    $display("CASE   expected %s: %s", flight.chosen.describe(), bytes_hex(expected, CASE_BYTES));
    $display("CASE   seen     meta %08h (%0d bytes): %s", flight.last_meta, flight.seen.size(),
             bytes_hex(flight.seen, CASE_BYTES));
  endfunction

  // beyond the header window an ingress gap reappears on egress wherever the egress beat before
  // it left as soon as its source was present
  function automatic void check_gaps(pmap_flight flight);
    longint ingress_gap;
    longint egress_gap;
    if (flight.chosen == null || flight.chosen.drop) return;
    for (int k = WINDOW_BEATS + 1; k < flight.out_cycle.size(); k++) begin
      if (k >= flight.frame.beat_cycle.size()) break;
      if (flight.chosen.source_beat(k - 1) != k - 1 || flight.chosen.source_beat(k) != k) break;
      if (flight.out_cycle[k-1] != flight.frame.beat_cycle[k-1] + longint'(PRESENT_DELAY)) continue;
      ingress_gap = flight.frame.beat_cycle[k] - flight.frame.beat_cycle[k-1];
      egress_gap = flight.out_cycle[k] - flight.out_cycle[k-1];
      gap_checks++;
      if (egress_gap != ingress_gap) begin
        fail($sformatf("%s egress beats %0d and %0d are %0d enabled cycles apart, ingress %0d",
                       flight.frame.name(), k - 1, k, egress_gap, ingress_gap));
        break;
      end
    end
  endfunction

  // long runs log every egress_every-th frame for the header check
  function automatic void write_egress(pmap_flight flight);
    // frames built by a test have no case file to check them against
    if (egress_file == 0 || flight.frame.case_index < 0) return;
    egress_considered++;
    if (egress_every > 1 && (egress_considered - 1) % egress_every != 0) return;
    if (egress_bank_written[flight.frame.port] >= 0 && flight.chosen != null &&
        flight.chosen.bank != egress_bank_written[flight.frame.port]) begin
      egress_bank_written[flight.frame.port] = flight.chosen.bank;
      $fwrite(egress_file, "# bank %0d %0d\n", flight.frame.port, flight.chosen.bank);
    end
    $fwrite(egress_file, "%s %0d %0d %08h %0d ", flight.frame.case_name, flight.frame.case_index,
            flight.frame.port, flight.last_meta, flight.seen.size());
    foreach (flight.seen[i]) $fwrite(egress_file, "%02h", flight.seen[i]);
    $fwrite(egress_file, "\n");
    egress_frames++;
  endfunction

  task automatic drive_sink(int port);
    if (sink_stall[port] > 0) begin
      sink_stall[port]--;
      egress_tready[port] <= 1'b0;
      return;
    end
    if (sink_ready_percent[port] >= 100) begin
      egress_tready[port] <= 1'b1;
      return;
    end
    if (sink_hold[port] > 0) begin
      sink_hold[port]--;
      return;
    end
    egress_tready[port] <= rng.chance(sink_ready_percent[port]);
    sink_hold[port] = int'(rng.below(sink_burst[port] + 1));
  endtask

  // control port master, one access at a time
  task automatic step_axil();
    case (axil_state)
      AXIL_IDLE: begin
        if (axil_queue.size() != 0) begin
          axil_current = axil_queue.pop_front();
          axil_started = cycle;
          if (axil_current.write) begin
            axil_awvalid <= 1'b1;
            axil_awaddr <= axil_current.address;
            axil_wvalid <= 1'b1;
            axil_wdata <= axil_current.data;
            axil_wstrb <= axil_current.strobe;
            axil_address_done = 1'b0;
            axil_data_done = 1'b0;
            axil_state = AXIL_WRITE;
          end else begin
            axil_arvalid <= 1'b1;
            axil_araddr <= axil_current.address;
            axil_state = AXIL_READ;
          end
        end
      end
      AXIL_WRITE: begin
        if (axil_awvalid && axil_awready) begin
          axil_address_done = 1'b1;
          axil_awvalid <= 1'b0;
        end
        if (axil_wvalid && axil_wready) begin
          axil_data_done = 1'b1;
          axil_wvalid <= 1'b0;
        end
        if (axil_address_done && axil_data_done) begin
          axil_accept_cycle = cycle;
          axil_execute_enabled = enabled_cycle;
          axil_execute_fresh = probe_pipe_en;
          if (axil_current.address == REG_COMMIT && axil_current.data[0] &&
              axil_current.strobe[0] && !model.shadow_locked) begin
            commit_window = 1'b1;
            commit_new_seen = 1'b0;
            commit_write_cycle = enabled_cycle;
          end
          axil_bready <= 1'b1;
          axil_state = AXIL_WRITE_RESPONSE;
        end
      end
      AXIL_WRITE_RESPONSE: begin
        if (axil_bvalid && axil_bready) begin
          axil_bready <= 1'b0;
          axil_result_resp = axil_bresp;
          axil_result_data = '0;
          axil_result_cycle = cycle;
          axil_completed++;
          axil_state = AXIL_IDLE;
        end
      end
      AXIL_READ: begin
        if (axil_arvalid && axil_arready) begin
          axil_accept_cycle = cycle;
          axil_sample_enabled = enabled_cycle;
          axil_sample_fresh = probe_pipe_en;
          axil_arvalid <= 1'b0;
          axil_rready <= 1'b1;
          axil_state = AXIL_READ_RESPONSE;
        end
      end
      AXIL_READ_RESPONSE: begin
        if (axil_rvalid && axil_rready) begin
          axil_rready <= 1'b0;
          axil_result_resp = axil_rresp;
          axil_result_data = axil_rdata;
          axil_result_cycle = cycle;
          axil_completed++;
          axil_state = AXIL_IDLE;
        end
      end
      default: axil_state = AXIL_IDLE;
    endcase
    if (axil_state != AXIL_IDLE && cycle - axil_started > longint'(AXIL_TIMEOUT)) begin
      fail($sformatf("control access to %04h got no response in %0d cycles",
                     axil_current.address, AXIL_TIMEOUT));
      report_and_finish();
    end
  endtask

  // no port takes a transfer while the block is in reset
  task automatic observe_reset();
    for (int p = 0; p < PORTS; p++) begin
      check(ingress_tready[p] !== 1'b1, $sformatf("s%0d_axis_tready high in reset", p));
      check(egress_tvalid[p] !== 1'b1, $sformatf("m%0d_axis_tvalid high in reset", p));
    end
    check(axil_awready !== 1'b1 && axil_wready !== 1'b1 && axil_arready !== 1'b1,
          "control port ready in reset");
    check(axil_bvalid !== 1'b1 && axil_rvalid !== 1'b1, "control port response in reset");
    check(fb_in_tready !== 1'b1, "s_fb_axis_tready high in reset");
    check(fb_out_tvalid !== 1'b1, "m_fb_axis_tvalid high in reset");
  endtask

  // every clock edge, in pipeline order
  always @(posedge clk) begin : tick
    bit accepted[PORTS];
    bit feedback_taken;
    tod_during = tod;
    cycle++;
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      fail($sformatf("watchdog: no end after %0d cycles", watchdog_limit));
      report_and_finish();
    end

    if (!rst_n) begin
      // before the first edge the outputs hold their random power-on values
      if (cycle > 1) observe_reset();
      ingress_tvalid <= '0;
      axil_awvalid <= 1'b0;
      axil_wvalid <= 1'b0;
      axil_arvalid <= 1'b0;
      axil_bready <= 1'b0;
      axil_rready <= 1'b0;
      fb_in_tvalid <= 1'b0;
      irq_previous = 1'b0;
      sweep_known = 1'b0;
      release_edges = 0;
      admit_tag_known = 1'b0;
      operations_unadmitted = 0;
      modes_step();
    end else begin
      for (int p = 0; p < PORTS; p++)
        if (ingress_tready[p] && !probe_pipe_en)
          fail($sformatf("s%0d_axis_tready high with pipe_en low", p));

      observe_admission();
      for (int p = 0; p < PORTS; p++) begin
        accepted[p] = ingress_tvalid[p] && ingress_tready[p];
        observe_ingress(p);
      end
      observe_release();
      for (int p = 0; p < PORTS; p++) observe_egress(p);
      feedback_taken = fb_in_tvalid && fb_in_tready;
      observe_feedback();
      modes_step();
      if (irq && !irq_previous) irq_rise_cycle = enabled_cycle;
      if (!irq && irq_previous) irq_fall_cycle = enabled_cycle;
      irq_previous = irq;
      if (probe_pipe_en) enabled_cycle++;

      // The internal reset ends on the second edge after the release. The clear then takes
      // BUCKETS enabled cycles, and the sweep pointer stands at position 0 in the cycle after.
      if (release_edges < 2) begin
        release_edges++;
        if (release_edges == 2) begin
          sweep_base = -longint'(CLEAR_CYCLES);
          sweep_base_cycle = enabled_cycle;
          sweep_known = 1'b1;
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        drive_ingress(p, accepted[p]);
        drive_sink(p);
      end
      drive_feedback(feedback_taken);
      step_axil();
    end
  end

  // control accesses, checked against the model

  task automatic axil_access(input bit write, input logic [AXIL_ADDR_W-1:0] address,
                             input logic [31:0] data, input logic [3:0] strobe,
                             output logic [1:0] resp, output logic [31:0] read_data);
    axil_request_t request;
    int done;
    request.write = write;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    done = axil_completed;
    axil_queue.push_back(request);
    while (axil_completed == done && !finished) @(posedge clk);
    resp = axil_result_resp;
    read_data = axil_result_data;
  endtask

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF);
    reg_expect_t want;
    logic [1:0] resp;
    logic [31:0] unused;
    want = model.write_register(address, data, strobe);
    axil_access(1'b1, address, data, strobe, resp, unused);
    if (sweep_known)
      model.timeout_write_done(address, data, strobe, sweep_at(axil_execute_enabled),
                               axil_execute_fresh);
    if (want.known)
      check(resp == want.resp, $sformatf("write %04h = %08h strobe %h answered %02b, expected %02b",
                                         address, data, strobe, resp, want.resp));
  endtask

  task automatic axil_write_expect(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                                   input logic [1:0] resp_expected);
    logic [1:0] resp;
    logic [31:0] unused;
    axil_access(1'b1, address, data, 4'hF, resp, unused);
    check(resp == resp_expected, $sformatf("write %04h = %08h answered %02b, expected %02b",
                                           address, data, resp, resp_expected));
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data);
    reg_expect_t want;
    logic [1:0] resp;
    if (sweep_known && sweep_at(enabled_cycle) >= 0) model.sweep_to(sweep_at(enabled_cycle));
    want = model.read_register(address);
    axil_access(1'b0, address, '0, 4'h0, resp, data);
    if (trace_keys && address == REG_GLOBAL_COUNTER_BASE + AXIL_ADDR_W'(4 * GCNT_TIMEOUTS))
      $display("TRACE GCNT_TIMEOUTS sampled %0d block %0d model %0d pending %0d",
               axil_sample_enabled, data, model.global_counter[GCNT_TIMEOUTS],
               model.timeouts_pending());
    check(resp == want.resp, $sformatf("read %04h answered %02b, expected %02b", address, resp,
                                       want.resp));
    if (want.known)
      check(data == want.data, $sformatf("read %04h returned %08h, expected %08h", address, data,
                                         want.data));
    else if (model.feedback_open_low.size() != 0 && model.feedback_ignore_address(address))
      check(model.feedback_read_ok(address, data),
            $sformatf("read %04h returned %08h, the model allows %s", address, data,
                      model.feedback_read_range(address)));
    else if (!model.timeout_read_ok(address, data, sweep_at(axil_sample_enabled),
                                    axil_sample_fresh))
      fail($sformatf("read %04h returned %08h, the model allows %s", address, data,
                     model.timeout_read_range(address)));

    // the sweep as placed from the reset, at the cycle the read sampled it
    if (sweep_known && (address == REG_SWEEP || address == REG_EPOCH)) begin
      longint position;
      logic [31:0] expected;
      position = sweep_at(axil_sample_enabled);
      if (position < 0) position = 0;
      expected = address == REG_SWEEP ? 32'(position % longint'(TABLE_LOCATIONS)) :
          32'(EPOCH_W'(position / longint'(TABLE_LOCATIONS)));
      check(data == expected, $sformatf("%s read %0d, expected %0d from the reset",
                                        address == REG_SWEEP ? "SWEEP" : "EPOCH", data, expected));
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // The sweep pointer moves one position per enabled cycle from the end of the post-reset clear,
  // so its position follows from the reset alone. Every read of EPOCH and SWEEP is checked
  // against it.
  function automatic longint sweep_at(longint enabled);
    return sweep_base + (enabled - sweep_base_cycle);
  endfunction

  task automatic check_sweep();
    logic [31:0] value;
    axil_read(REG_EPOCH, value);
    axil_read(REG_SWEEP, value);
  endtask

  // A context operation written through CTX_CMD runs in the model when the next packet at S0
  // shows a skipped tag, or here once CTX_STATUS.done is read with no packet behind it. The tag
  // of one run here is then skipped by the next packet and must not start another operation.
  task automatic wait_context_operation(int limit = 20000);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      axil_read(REG_CTX_STATUS, status);
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("context operation not done in %0d cycles", limit));
        return;
      end
    end while (!status[CTX_STATUS_DONE_BIT] && !finished);
    if (model.operation_pending != 0) begin
      model.run_pending_operation();
      operations_unadmitted++;
    end
    model.operation_seen_done();
  endtask
