// Port numbers are whole integers of which only bit 0 selects, and the record comparison reads
// only the fields set at s0.
/* verilator lint_off UNUSEDSIGNAL */
module pmap_ingress_tb;
  import pmap_pkg::*;
  import pmap_ingress_frame_pkg::*;

  localparam int unsigned CYCLES = 150_000;
  localparam int unsigned DRAIN_LIMIT = 20_000;
  localparam int unsigned RESETS = 3;
  localparam int unsigned LONG_RESERVE = 4;
  localparam int unsigned PBUF_LIMIT = PBUF_DEPTH - 1;
  localparam int unsigned COMMIT_SETTLE = PIPE_DEPTH + 1;
  localparam int unsigned MAX_FRAME = 1518;
  localparam int unsigned FRAME_SLOTS = 1 << SLOT_FRAME_W;
  localparam int unsigned SATURATION_PHASE = 1;
  localparam int unsigned SATURATION_WARMUP = 2;
  // own slots of a port in one frame, less its maintenance and feedback slot
  localparam int unsigned SATURATED_SHARE = FRAME_SLOTS / 2 - 2;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    axis_user_in_t     user;
    pbuf_addr_t        addr;
  } window_beat_t;

  // dut
  logic                                     clk;
  logic                                     rst_n;
  logic                                     pipe_en;
  logic                                     init_done;
  logic           [PORTS-1:0]               s_axis_tvalid;
  logic           [PORTS-1:0]               s_axis_tready;
  logic           [PORTS-1:0][  DATA_W-1:0] s_axis_tdata;
  logic           [PORTS-1:0][  KEEP_W-1:0] s_axis_tkeep;
  logic           [PORTS-1:0]               s_axis_tlast;
  axis_user_in_t  [PORTS-1:0]               s_axis_tuser;
  logic           [TOD_W-1:0]               tod;
  logic                                     ctrl_ingress_bank;
  carrier_entry_t [      1:0][CARRIERS-1:0] ctrl_ingress_carrier_table;
  logic                                     ctrl_ingress_maint_valid;
  logic                                     ingress_ctrl_maint_ready;
  maint_t                                   ctrl_ingress_maint;
  logic                                     timebase_ingress_maint_valid;
  logic                                     ingress_timebase_maint_ready;
  maint_t                                   timebase_ingress_maint;
  logic                                     feedback_ingress_valid;
  fb_element_t                              feedback_ingress_element;
  logic                                     ingress_feedback_ready;
  pkt_ctrl_t                                ingress_parser_ctrl_s0;
  logic           [HDR_W-1:0]               ingress_parser_header_s0;
  maint_t                                   ingress_parser_maint_s0;
  logic                                     ingress_hdrbuf_wr_en;
  tag_t                                     ingress_hdrbuf_wr_addr;
  logic           [HDR_W-1:0]               ingress_hdrbuf_wr_data;
  logic           [PORTS-1:0]               ingress_pbuf_wr_en;
  pbuf_addr_t     [PORTS-1:0]               ingress_pbuf_wr_addr;
  beat_t          [PORTS-1:0]               ingress_pbuf_wr_data;
  pbuf_addr_t     [PORTS-1:0]               realigner_ingress_pbuf_rd_ptr;
  logic                                     ingress_ctrl_admit_valid;
  logic                                     ingress_ctrl_admit_port;

  pmap_ingress u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pipe_en                      (pipe_en),
      .init_done                    (init_done),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tkeep                 (s_axis_tkeep),
      .s_axis_tlast                 (s_axis_tlast),
      .s_axis_tuser                 (s_axis_tuser),
      .tod                          (tod),
      .ctrl_ingress_bank            (ctrl_ingress_bank),
      .ctrl_ingress_carrier_table   (ctrl_ingress_carrier_table),
      .ctrl_ingress_maint_valid     (ctrl_ingress_maint_valid),
      .ingress_ctrl_maint_ready     (ingress_ctrl_maint_ready),
      .ctrl_ingress_maint           (ctrl_ingress_maint),
      .timebase_ingress_maint_valid (timebase_ingress_maint_valid),
      .ingress_timebase_maint_ready (ingress_timebase_maint_ready),
      .timebase_ingress_maint       (timebase_ingress_maint),
      .feedback_ingress_valid       (feedback_ingress_valid),
      .feedback_ingress_element     (feedback_ingress_element),
      .ingress_feedback_ready       (ingress_feedback_ready),
      .ingress_parser_ctrl_s0       (ingress_parser_ctrl_s0),
      .ingress_parser_header_s0     (ingress_parser_header_s0),
      .ingress_parser_maint_s0      (ingress_parser_maint_s0),
      .ingress_hdrbuf_wr_en         (ingress_hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr       (ingress_hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data       (ingress_hdrbuf_wr_data),
      .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
      .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
      .ingress_pbuf_wr_data         (ingress_pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
      .ingress_ctrl_admit_valid     (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port      (ingress_ctrl_admit_port)
  );

  // random source
  longint unsigned random_state;

  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'((next_random() >> 32) % longint'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int unsigned chunk = 0; chunk < DATA_W / 64; chunk++) begin
      data[chunk*64+:64] = next_random();
    end
    return data;
  endfunction

  function automatic maint_t random_maint(input bit from_timebase);
    maint_t request;
    if (from_timebase) begin
      request.op = MAINT_INVALIDATE;
    end else begin
      request.op = maint_op_e'(3'(1 + random_below(3)));
    end
    request.ctx_id = ctx_id_t'(next_random());
    for (int unsigned word = 0; word < CTX_KEY_WORDS; word++) begin
      request.key[word*32+:32] = 32'(next_random());
    end
    return request;
  endfunction

  function automatic carrier_entry_t random_carrier_entry();
    carrier_entry_t entry;
    entry = carrier_entry_t'(32'(next_random()));
    entry.reserved = '0;
    entry.growth_bytes = 7'(random_below(128));
    return entry;
  endfunction

  // statistics and errors
  int unsigned     error_count;
  int unsigned     cycle_count;
  longint unsigned seed_value;
  int unsigned     frames_started       [PORTS];
  int unsigned     frames_admitted      [PORTS];
  int unsigned     frames_discarded     [PORTS];
  int unsigned     short_frames;
  int unsigned     long_frames;
  int unsigned     tiny_frames;
  int unsigned     beats_written;
  int unsigned     lent_slots;
  int unsigned     owner_conflicts;
  int unsigned     maint_taken          [    2];
  int unsigned     maint_contended;
  int unsigned     pbuf_full_cycles;
  int unsigned     credit_waits;
  int unsigned     bank_flips;
  int unsigned     shadow_writes;
  int unsigned     reset_count;
  int unsigned     first_cycle_frames;
  int unsigned     frozen_cycles;
  int unsigned     maint_slot_bubbles;
  int unsigned     elements_offered;
  int unsigned     elements_entered;
  int unsigned     elements_discarded;
  int unsigned     feedback_slots_taken;
  int unsigned     feedback_slots_owned;
  int unsigned     feedback_slots_lent;
  int unsigned     free_slots_taken;
  int unsigned     element_init_waits;
  int unsigned     element_frozen_waits;
  int unsigned     saturated_frames;
  int unsigned     saturated_low_share;

  task automatic report(input string message);
    error_count++;
    if (error_count <= 30) begin
      $display("ingress: cycle %0d: %s", cycle_count, message);
    end
  endtask

  // reference model of the slot frame, the splitter and the credit rule
  bit                          model_run;
  longint unsigned             model_enabled;
  int unsigned                 model_tag;
  bit                          model_turn_timebase;
  bit                          model_element_waiting;
  window_beat_t                model_window          [PORTS] [$];
  bit                          model_streaming       [PORTS];
  longint unsigned             model_next_allowed    [PORTS];
  int unsigned                 model_wr_ptr          [PORTS];
  pkt_ctrl_t                   expected_ctrl;
  logic            [HDR_W-1:0] expected_header;
  maint_t                      expected_maint;

  // slot use in whole frames of the saturation phase
  bit                          saturation;
  int unsigned                 saturation_frame;
  int unsigned                 frame_admits          [PORTS];
  int unsigned                 frame_elements;

  // admissions seen by the bound check
  longint unsigned             last_admit_cycle      [PORTS];
  int unsigned                 last_admit_reserve    [PORTS];
  bit                          last_admit_known      [PORTS];

  // payload buffer reads by the realigner stand-in
  longint unsigned             write_cycles          [PORTS] [$];
  int unsigned                 rd_ptr_next           [PORTS];
  int unsigned                 free_latency;
  bit                          free_stalled;

  task automatic model_reset();
    model_run = 1'b0;
    model_enabled = 0;
    model_tag = 0;
    model_turn_timebase = 1'b0;
    model_element_waiting = 1'b0;
    saturation_frame = 0;
    expected_ctrl = '0;
    expected_maint = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      model_window[port].delete();
      model_streaming[port] = 1'b0;
      model_next_allowed[port] = 0;
      model_wr_ptr[port] = 0;
      write_cycles[port].delete();
      rd_ptr_next[port] = 0;
      last_admit_known[port] = 1'b0;
    end
  endtask

  function automatic bit window_complete(input int unsigned port);
    return (model_window[port].size() == WINDOW_BEATS) ||
        ((model_window[port].size() != 0) && model_window[port][$].last);
  endfunction

  function automatic int unsigned keep_bytes(input logic [KEEP_W-1:0] keep);
    int unsigned count;
    count = 0;
    for (int unsigned offset = 0; offset < KEEP_W; offset++) begin
      count += int'(keep[offset]);
    end
    return count;
  endfunction

  // s0 record of the packet held in a window
  task automatic model_admit_record(input int unsigned port, output pkt_ctrl_t record,
                                    output logic [HDR_W-1:0] header, output int unsigned reserve);
    int unsigned    length;
    int unsigned    growth;
    bit             known;
    carrier_entry_t entry;

    known  = model_window[port][$].last;
    length = 0;
    header = '0;
    for (int unsigned index = 0; index < model_window[port].size(); index++) begin
      length += keep_bytes(model_window[port][index].keep);
      if (index < HDR_BYTES / BEAT_BYTES) begin
        for (int unsigned offset = 0; offset < BEAT_BYTES; offset++) begin
          if (model_window[port][index].keep[offset]) begin
            header[(index*BEAT_BYTES+offset)*8+:8] = model_window[port][index].data[offset*8+:8];
          end
        end
      end
    end
    entry = ctrl_ingress_carrier_table[ctrl_ingress_bank][model_window[port][0].user.carrier];
    growth = (int'(entry.growth_bytes) > MAX_GROWTH_BYTES) ? MAX_GROWTH_BYTES : int'(entry.growth_bytes);
    reserve = known ? (length + growth + BEAT_BYTES - 1) / BEAT_BYTES : LONG_RESERVE;

    record = '0;
    record.valid = 1'b1;
    record.port = 1'(port);
    record.tag = tag_t'(model_tag);
    record.bank = ctrl_ingress_bank;
    record.user = model_window[port][0].user;
    record.tod_sample = tod;
    record.frame_length = known ? frame_len_t'(length) : '0;
    record.length_known = known;
    record.pbuf_start = model_window[port][0].addr;
    record.window_beats = 2'(model_window[port].size());
    record.reserved_beats = known ? 3'(reserve) : '0;
    record.growth_bytes = 7'(growth);
    record.carrier_cfg = entry;
    record.maint_op = MAINT_NONE;
  endtask

  function automatic string ctrl_difference(input pkt_ctrl_t seen, input pkt_ctrl_t want);
    string text;
    text = "";
    if (seen.port !== want.port) text = {text, $sformatf(" port %0d/%0d", seen.port, want.port)};
    if (seen.tag !== want.tag) text = {text, $sformatf(" tag %0d/%0d", seen.tag, want.tag)};
    if (seen.bank !== want.bank) text = {text, $sformatf(" bank %0d/%0d", seen.bank, want.bank)};
    if (seen.user !== want.user) text = {text, " user"};
    if (seen.tod_sample !== want.tod_sample) text = {text, " tod"};
    if (seen.frame_length !== want.frame_length || seen.length_known !== want.length_known) begin
      text = {
        text,
        $sformatf(
            " length %0d,%b/%0d,%b",
            seen.frame_length,
            seen.length_known,
            want.frame_length,
            want.length_known
        )
      };
    end
    if (seen.pbuf_start !== want.pbuf_start) begin
      text = {text, $sformatf(" start %0d/%0d", seen.pbuf_start, want.pbuf_start)};
    end
    if (seen.window_beats !== want.window_beats) begin
      text = {text, $sformatf(" window %0d/%0d", seen.window_beats, want.window_beats)};
    end
    if (seen.reserved_beats !== want.reserved_beats || seen.growth_bytes !== want.growth_bytes) begin
      text = {
        text,
        $sformatf(
            " reserve %0d,%0d/%0d,%0d",
            seen.reserved_beats,
            seen.growth_bytes,
            want.reserved_beats,
            want.growth_bytes
        )
      };
    end
    if (seen.carrier_cfg !== want.carrier_cfg) begin
      text = {text, $sformatf(" carrier %h/%h", seen.carrier_cfg, want.carrier_cfg)};
    end
    if (seen.maint_op !== want.maint_op) begin
      text = {text, $sformatf(" op %0d/%0d", seen.maint_op, want.maint_op)};
    end
    if (text == "") begin
      text = " later-stage fields not zero";
    end
    return text;
  endfunction

  // one cycle: expected outputs against the dut, then the clock edge
  task automatic model_cycle();
    bit                      accept_en;
    bit                      slot_maint;
    int unsigned             owner;
    int                      admitted;
    bit          [PORTS-1:0] offer;
    bit          [PORTS-1:0] want_ready;
    bit          [PORTS-1:0] handshake;
    bit                      ctrl_ready;
    bit                      timebase_ready;
    bit                      take_ctrl;
    bit                      take_timebase;
    bit                      slot_feedback;
    bit                      packet_slot;
    bit                      element_ready;
    bit                      element_handshake;
    int unsigned             slot;
    pkt_ctrl_t               next_ctrl;
    logic        [HDR_W-1:0] next_header;
    maint_t                  next_maint;
    int unsigned             reserve;

    // registered outputs
    if (ingress_parser_ctrl_s0.valid !== expected_ctrl.valid) begin
      report($sformatf("s0 valid %b expected %b", ingress_parser_ctrl_s0.valid, expected_ctrl.valid
             ));
    end else if (expected_ctrl.valid) begin
      if (ingress_parser_ctrl_s0 !== expected_ctrl) begin
        report($sformatf(
               "s0 record differs: %s", ctrl_difference(ingress_parser_ctrl_s0, expected_ctrl)));
      end
      if (expected_ctrl.maint_op == MAINT_NONE) begin
        if (ingress_parser_header_s0 !== expected_header) begin
          report("s0 header vector differs from the model");
        end
      end else if (ingress_parser_maint_s0 !== expected_maint) begin
        report("s0 maintenance payload differs from the model");
      end
    end
    if (ingress_hdrbuf_wr_en !== (pipe_en && expected_ctrl.valid &&
                                  (expected_ctrl.maint_op == MAINT_NONE))) begin
      report($sformatf("header buffer write enable %b", ingress_hdrbuf_wr_en));
    end else if (ingress_hdrbuf_wr_en) begin
      if (ingress_hdrbuf_wr_addr !== expected_ctrl.tag ||
          ingress_hdrbuf_wr_data !== expected_header) begin
        report("header buffer write differs from the model");
      end
    end
    if (ingress_ctrl_admit_valid !== ingress_hdrbuf_wr_en ||
        (ingress_ctrl_admit_valid && ingress_ctrl_admit_port !== expected_ctrl.port)) begin
      report("admission count event differs from the model");
    end

    // decisions of this cycle
    slot = int'(model_enabled % (1 << SLOT_FRAME_W));
    slot_maint = (slot == MAINT_SLOT_EVEN) || (slot == MAINT_SLOT_ODD);
    slot_feedback = (slot == FB_SLOT_EVEN) || (slot == FB_SLOT_ODD);
    packet_slot = !slot_maint && !(slot_feedback && model_element_waiting);
    owner = slot % 2;
    accept_en = pipe_en && init_done && model_run;
    for (int unsigned port = 0; port < PORTS; port++) begin
      offer[port] = accept_en && window_complete(port) &&
          (model_enabled >= model_next_allowed[port]);
      if (accept_en && window_complete(port) && (model_enabled < model_next_allowed[port])) begin
        credit_waits++;
      end
    end
    admitted = -1;
    if (packet_slot) begin
      if (offer[owner]) begin
        admitted = int'(owner);
      end else if (offer[1-owner]) begin
        admitted = int'(1 - owner);
        lent_slots++;
      end
      if (offer[0] && offer[1]) begin
        owner_conflicts++;
      end
    end

    // an element waiting since the last cycle takes a feedback slot or any slot left free
    element_ready = accept_en && model_element_waiting && !slot_maint && (admitted < 0);
    element_handshake = feedback_ingress_valid && element_ready;
    if (ingress_feedback_ready !== element_ready) begin
      report(
          $sformatf(
          "feedback ready %b expected %b in slot %0d", ingress_feedback_ready, element_ready, slot
          ));
    end
    if (element_handshake) begin
      if (slot_feedback) begin
        feedback_slots_taken++;
      end else begin
        free_slots_taken++;
      end
    end else if (accept_en && slot_feedback && (admitted >= 0)) begin
      if (admitted == int'(owner)) begin
        feedback_slots_owned++;
      end else begin
        feedback_slots_lent++;
      end
    end
    if (feedback_ingress_valid && !init_done) begin
      element_init_waits++;
    end
    if (feedback_ingress_valid && !pipe_en) begin
      element_frozen_waits++;
    end
    model_element_waiting = feedback_ingress_valid && !element_handshake;

    ctrl_ready = accept_en && slot_maint && !(timebase_ingress_maint_valid && model_turn_timebase);
    timebase_ready = accept_en && slot_maint && !(ctrl_ingress_maint_valid && !model_turn_timebase);
    take_ctrl = ctrl_ready && ctrl_ingress_maint_valid;
    take_timebase = timebase_ready && timebase_ingress_maint_valid;
    if (accept_en && slot_maint && ctrl_ingress_maint_valid && timebase_ingress_maint_valid) begin
      maint_contended++;
    end
    if (accept_en && slot_maint && !take_ctrl && !take_timebase) begin
      maint_slot_bubbles++;
    end
    if (ingress_ctrl_maint_ready !== ctrl_ready ||
        ingress_timebase_maint_ready !== timebase_ready) begin
      report($sformatf(
             "maintenance ready %b%b expected %b%b",
             ingress_ctrl_maint_ready,
             ingress_timebase_maint_ready,
             ctrl_ready,
             timebase_ready
             ));
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      int unsigned level;
      bit          room;
      level = (model_wr_ptr[port] - int'(realigner_ingress_pbuf_rd_ptr[port])) % PBUF_DEPTH;
      room = level < PBUF_LIMIT;
      want_ready[port] = accept_en && room &&
          (model_streaming[port] || !window_complete(port) || (admitted == int'(port)));
      if (accept_en && !room && s_axis_tvalid[port]) begin
        pbuf_full_cycles++;
      end
      if (s_axis_tready[port] !== want_ready[port]) begin
        report($sformatf(
               "port %0d tready %b expected %b", port, s_axis_tready[port], want_ready[port]));
      end
      handshake[port] = s_axis_tvalid[port] && want_ready[port];
      if (ingress_pbuf_wr_en[port] !== handshake[port]) begin
        report($sformatf(
               "port %0d payload write enable %b expected %b",
               port,
               ingress_pbuf_wr_en[port],
               handshake[port]
               ));
      end else if (handshake[port]) begin
        if (int'(ingress_pbuf_wr_addr[port]) != model_wr_ptr[port] ||
            ingress_pbuf_wr_data[port].data !== s_axis_tdata[port] ||
            ingress_pbuf_wr_data[port].keep !== s_axis_tkeep[port] ||
            ingress_pbuf_wr_data[port].last !== s_axis_tlast[port]) begin
          report($sformatf(
                 "port %0d payload write at %0d differs (expected address %0d)",
                 port,
                 ingress_pbuf_wr_addr[port],
                 model_wr_ptr[port]
                 ));
        end
      end
    end

    if (!pipe_en) begin
      frozen_cycles++;
      return;
    end

    // clock edge
    next_ctrl   = '0;
    next_header = expected_header;
    next_maint  = '0;
    if (admitted >= 0) begin
      model_admit_record(admitted, next_ctrl, next_header, reserve);
      check_admission_bound(admitted, reserve, next_ctrl.length_known);
      if (next_ctrl.length_known) begin
        model_next_allowed[admitted] = model_enabled + longint'(reserve);
      end else begin
        model_next_allowed[admitted] = model_enabled + longint'(LONG_RESERVE);
      end
      model_streaming[admitted] = !next_ctrl.length_known;
      model_window[admitted].delete();
    end else if (take_ctrl || take_timebase) begin
      next_maint = take_ctrl ? ctrl_ingress_maint : timebase_ingress_maint;
      next_ctrl.valid = 1'b1;
      next_ctrl.port = 1'(owner);
      next_ctrl.tag = tag_t'(model_tag);
      next_ctrl.bank = ctrl_ingress_bank;
      next_ctrl.tod_sample = tod;
      next_ctrl.maint_op = next_maint.op;
      model_turn_timebase = take_ctrl;
      maint_taken[take_timebase]++;
    end else if (element_handshake) begin
      next_maint = '0;
      next_maint.op = MAINT_FEEDBACK;
      next_maint.ctx_id = feedback_ingress_element.cid;
      next_maint.key[FB_W-1:0] = feedback_ingress_element;
      next_ctrl.valid = 1'b1;
      next_ctrl.port = 1'(owner);
      next_ctrl.tag = tag_t'(model_tag);
      next_ctrl.bank = ctrl_ingress_bank;
      next_ctrl.tod_sample = tod;
      next_ctrl.maint_op = MAINT_FEEDBACK;
    end
    saturation_slot(slot, admitted, element_handshake);
    if (next_ctrl.valid) begin
      model_tag = (model_tag + 1) % TAGS;
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      if (handshake[port]) begin
        window_beat_t beat;
        beat.data = s_axis_tdata[port];
        beat.keep = s_axis_tkeep[port];
        beat.last = s_axis_tlast[port];
        beat.user = s_axis_tuser[port];
        beat.addr = pbuf_addr_t'(model_wr_ptr[port]);
        model_wr_ptr[port] = (model_wr_ptr[port] + 1) % PBUF_DEPTH;
        write_cycles[port].push_back(model_enabled);
        beats_written++;
        if (model_streaming[port]) begin
          if (model_next_allowed[port] > model_enabled) begin
            model_next_allowed[port]++;
          end
          if (beat.last) begin
            model_streaming[port] = 1'b0;
          end
        end else begin
          model_window[port].push_back(beat);
        end
      end
    end

    // realigner stand-in frees beats a fixed number of enabled cycles after their write
    for (int unsigned port = 0; port < PORTS; port++) begin
      int unsigned freed;
      freed = 0;
      while (!free_stalled && freed < 2 && write_cycles[port].size() != 0 &&
             write_cycles[port][0] + longint'(free_latency) <= model_enabled) begin
        void'(write_cycles[port].pop_front());
        rd_ptr_next[port] = (rd_ptr_next[port] + 1) % PBUF_DEPTH;
        freed++;
      end
    end

    expected_ctrl   = next_ctrl;
    expected_header = next_header;
    expected_maint  = next_maint;
    model_enabled++;
  endtask

  // With both ports offering in every cycle and an element always waiting, each port keeps
  // its own slots less one maintenance and one feedback slot per frame.
  task automatic saturation_slot(input int unsigned slot, input int admitted,
                                 input bit element_taken);
    if (slot == 0) begin
      if (saturation && saturation_frame > SATURATION_WARMUP) begin
        saturated_frames++;
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (frame_admits[port] < SATURATED_SHARE) begin
            saturated_low_share++;
            report($sformatf(
                   "port %0d won %0d slots of a saturated frame, share %0d",
                   port,
                   frame_admits[port],
                   SATURATED_SHARE
                   ));
          end
        end
        if (frame_elements != 2) begin
          report($sformatf("%0d elements in a saturated frame", frame_elements));
        end
      end
      saturation_frame = saturation ? saturation_frame + 1 : 0;
      frame_admits = '{0, 0};
      frame_elements = 0;
    end
    if (admitted >= 0) begin
      frame_admits[admitted]++;
    end
    if (element_taken) begin
      frame_elements++;
    end
  endtask

  // independent lower bound: no admission before the previous reservation ran out
  task automatic check_admission_bound(input int unsigned port, input int unsigned reserve,
                                       input bit known);
    if (last_admit_known[port] &&
        model_enabled < last_admit_cycle[port] + longint'(last_admit_reserve[port])) begin
      report($sformatf(
             "port %0d admitted %0d cycles after a packet reserving %0d",
             port,
             model_enabled - last_admit_cycle[port],
             last_admit_reserve[port]
             ));
    end
    last_admit_known[port]   = 1'b1;
    last_admit_cycle[port]   = model_enabled;
    last_admit_reserve[port] = known ? reserve : LONG_RESERVE;
  endtask

  // scoreboard against the frames as generated
  ingress_frame in_flight[PORTS][$];
  fb_element_t elements_taken[$];

  // every element taken enters s0 once, in order, as a feedback operation
  task automatic element_scoreboard_cycle();
    fb_element_t element;
    if (!pipe_en || !ingress_parser_ctrl_s0.valid ||
        (ingress_parser_ctrl_s0.maint_op != MAINT_FEEDBACK)) begin
      return;
    end
    if (elements_taken.size() == 0) begin
      report("feedback operation at s0 with no element taken");
      return;
    end
    element = elements_taken.pop_front();
    elements_entered++;
    if (ingress_parser_maint_s0.op != MAINT_FEEDBACK ||
        ingress_parser_maint_s0.ctx_id !== element.cid ||
        ingress_parser_maint_s0.key !== {{(CTX_KEY_WORDS * 32 - FB_W) {1'b0}}, element}) begin
      report($sformatf(
             "feedback operation at s0 carries %h, element taken %h",
             ingress_parser_maint_s0.key[FB_W-1:0],
             element
             ));
    end
    if (ingress_hdrbuf_wr_en || ingress_ctrl_admit_valid) begin
      report("feedback operation wrote the header buffer or counted as a packet");
    end
  endtask

  task automatic scoreboard_cycle();
    if (ingress_ctrl_admit_valid) begin
      int unsigned  port;
      ingress_frame frame;
      int unsigned  growth;
      port = int'(ingress_ctrl_admit_port);
      if (in_flight[port].size() == 0) begin
        report($sformatf("port %0d admitted a packet that was never sent", port));
        return;
      end
      frame = in_flight[port].pop_front();
      frames_admitted[port]++;
      if (ingress_parser_header_s0 !== frame.header()) begin
        report($sformatf("port %0d frame %0d header vector differs", port, frame.id));
      end
      if (ingress_parser_ctrl_s0.user !== frame.user) begin
        report($sformatf("port %0d frame %0d tuser differs", port, frame.id));
      end
      if (ingress_parser_ctrl_s0.length_known !== frame.in_window() ||
          (frame.in_window() && int'(ingress_parser_ctrl_s0.frame_length) != frame.length)) begin
        report($sformatf(
               "port %0d frame %0d length %0d known %b (frame is %0d bytes)",
               port,
               frame.id,
               ingress_parser_ctrl_s0.frame_length,
               ingress_parser_ctrl_s0.length_known,
               frame.length
               ));
      end
      if (int'(ingress_parser_ctrl_s0.window_beats) !=
          ((frame.beats() < WINDOW_BEATS) ? frame.beats() : WINDOW_BEATS)) begin
        report($sformatf(
               "port %0d frame %0d window beats %0d",
               port,
               frame.id,
               ingress_parser_ctrl_s0.window_beats
               ));
      end
      if (ingress_parser_ctrl_s0.pbuf_start !== frame.start) begin
        report($sformatf(
               "port %0d frame %0d payload start %0d expected %0d",
               port,
               frame.id,
               ingress_parser_ctrl_s0.pbuf_start,
               frame.start
               ));
      end
      growth = int'(ingress_parser_ctrl_s0.carrier_cfg.growth_bytes);
      if (growth > MAX_GROWTH_BYTES) begin
        growth = MAX_GROWTH_BYTES;
      end
      if (int'(ingress_parser_ctrl_s0.growth_bytes) != growth ||
          int'(ingress_parser_ctrl_s0.reserved_beats) !=
          (frame.in_window() ? (frame.length + growth + BEAT_BYTES - 1) / BEAT_BYTES : 0)) begin
        report($sformatf(
               "port %0d frame %0d growth %0d reserve %0d",
               port,
               frame.id,
               ingress_parser_ctrl_s0.growth_bytes,
               ingress_parser_ctrl_s0.reserved_beats
               ));
      end
    end
  endtask

  // upstream sources
  ingress_frame driver_frame            [PORTS];
  int unsigned  driver_beat             [PORTS];
  bit           driver_presenting       [PORTS];
  bit           handshake_seen          [PORTS];
  int unsigned  gap_percent             [PORTS];
  int unsigned  frame_mix;
  int unsigned  carrier_span;
  int unsigned  next_frame_id;
  bit           generating;
  bit           force_first_beat;
  bit           reset_due;

  bit           ctrl_handshake_seen;
  bit           timebase_handshake_seen;
  bit           element_handshake_seen;
  bit           force_element;
  int unsigned  element_percent;
  int unsigned  maint_percent;
  int unsigned  pipe_en_percent;
  int unsigned  init_delay;
  int unsigned  cycles_since_reset;

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = random_below(100);
    if (saturation) begin
      return 64;
    end
    if (pick < 8) begin
      int unsigned edges[12] = '{64, 65, 127, 128, 129, 191, 192, 193, 255, 256, 257, MAX_FRAME};
      return edges[random_below(12)];
    end else if (pick < 14) begin
      return 1 + random_below(MIN_FRAME_BYTES - 1);
    end else if (pick < 14 + frame_mix) begin
      return 64 + random_below(WINDOW_BYTES - 64 + 1);
    end else begin
      return 64 + random_below(MAX_FRAME - 64 + 1);
    end
  endfunction

  function automatic ingress_frame new_frame(input int unsigned port);
    ingress_frame  frame;
    axis_user_in_t user;
    user.tod = next_random();
    user.direction = 1'(next_random());
    user.carrier = CARRIER_W'(random_below(carrier_span));
    frame = new(next_frame_id, random_length(), user);
    next_frame_id++;
    foreach (frame.bytes[index]) begin
      frame.bytes[index] = 8'(next_random());
    end
    if (frame.length < MIN_FRAME_BYTES) begin
      tiny_frames++;
    end
    if (frame.in_window()) begin
      short_frames++;
    end else begin
      long_frames++;
    end
    frames_started[port]++;
    return frame;
  endfunction

  task automatic present_beat(input int unsigned port);
    ingress_frame frame;
    frame = driver_frame[port];
    s_axis_tvalid[port] = 1'b1;
    s_axis_tdata[port] = frame.beat_data(driver_beat[port], random_data());
    s_axis_tkeep[port] = frame.beat_keep(driver_beat[port]);
    s_axis_tlast[port] = (driver_beat[port] + 1 == frame.beats());
    // tuser counts on the first beat only, so later beats carry noise
    s_axis_tuser[port] = (driver_beat[port] == 0) ? frame.user :
        axis_user_in_t'({next_random(), next_random()});
    driver_presenting[port] = 1'b1;
  endtask

  task automatic drive_port(input int unsigned port);
    if (driver_presenting[port] && handshake_seen[port]) begin
      driver_presenting[port] = 1'b0;
      driver_beat[port]++;
      if (driver_beat[port] == driver_frame[port].beats()) begin
        driver_frame[port] = null;
      end
    end
    if (driver_presenting[port]) begin
      return;
    end
    if (driver_frame[port] == null && (!generating && !force_first_beat)) begin
      s_axis_tvalid[port] = 1'b0;
      return;
    end
    if (!force_first_beat && chance(gap_percent[port])) begin
      s_axis_tvalid[port] = 1'b0;
      s_axis_tdata[port]  = random_data();
      return;
    end
    if (driver_frame[port] == null) begin
      driver_frame[port] = new_frame(port);
      driver_beat[port]  = 0;
    end
    present_beat(port);
  endtask

  task automatic drive_maint();
    if (!ctrl_ingress_maint_valid || ctrl_handshake_seen) begin
      ctrl_ingress_maint_valid = chance(maint_percent);
      ctrl_ingress_maint = random_maint(1'b0);
    end
    if (!timebase_ingress_maint_valid || timebase_handshake_seen) begin
      timebase_ingress_maint_valid = chance(maint_percent);
      timebase_ingress_maint = random_maint(1'b1);
    end
  endtask

  // feedback fifo head, held until taken, dropped by reset
  task automatic drive_element();
    if (element_handshake_seen) begin
      feedback_ingress_valid = 1'b0;
    end
    if (!feedback_ingress_valid && (force_element || (generating && chance(element_percent)))) begin
      feedback_ingress_valid   = 1'b1;
      feedback_ingress_element = fb_element_t'(next_random());
      elements_offered++;
    end
    force_element = 1'b0;
  endtask

  // carrier table with shadow writes, commit and flip as the control plane does them
  typedef enum int unsigned {
    TABLE_OPEN,
    TABLE_LOCKED,
    TABLE_SETTLING
  } table_state_e;

  table_state_e table_state;
  int unsigned  table_wait;
  bit           last_cycle_enabled;

  task automatic drive_table();
    bit shadow;
    shadow = !ctrl_ingress_bank;
    case (table_state)
      TABLE_OPEN: begin
        if (chance(20)) begin
          ctrl_ingress_carrier_table[shadow][random_below(carrier_span)] = random_carrier_entry();
          shadow_writes++;
        end
        if (chance(1)) begin
          table_state = TABLE_LOCKED;
          table_wait  = random_below(8);
        end
      end
      TABLE_LOCKED: begin
        if (table_wait != 0) begin
          table_wait--;
        end else if (last_cycle_enabled) begin
          ctrl_ingress_bank = shadow;
          bank_flips++;
          table_state = TABLE_SETTLING;
          table_wait  = COMMIT_SETTLE;
        end
      end
      default: begin
        if (last_cycle_enabled && table_wait != 0) begin
          table_wait--;
        end
        if (table_wait == 0) begin
          ctrl_ingress_carrier_table[shadow] = ctrl_ingress_carrier_table[ctrl_ingress_bank];
          table_state = TABLE_OPEN;
        end
      end
    endcase
  endtask

  task automatic drive_cycle();
    last_cycle_enabled = pipe_en;
    drive_table();
    pipe_en = chance(pipe_en_percent);
    init_done = cycles_since_reset >= init_delay;
    tod = next_random();
    for (int unsigned port = 0; port < PORTS; port++) begin
      drive_port(port);
      realigner_ingress_pbuf_rd_ptr[port] = pbuf_addr_t'(rd_ptr_next[port]);
    end
    drive_maint();
    drive_element();
    if (force_first_beat) begin
      first_cycle_frames += PORTS;
    end
    force_first_beat = 1'b0;
    cycles_since_reset++;
  endtask

  task automatic abort_sources();
    for (int unsigned port = 0; port < PORTS; port++) begin
      // frames still waiting for admission, and the frame whose first beat never went in
      frames_discarded[port] += in_flight[port].size();
      if (driver_frame[port] != null && driver_beat[port] == 0 && !handshake_seen[port]) begin
        frames_discarded[port]++;
      end
      driver_frame[port] = null;
      driver_presenting[port] = 1'b0;
      in_flight[port].delete();
    end
    // an element taken at the last edge is still driven, and counts once
    elements_discarded += elements_taken.size() +
        int'(feedback_ingress_valid && !element_handshake_seen);
    elements_taken.delete();
    feedback_ingress_valid = 1'b0;
  endtask

  // per-cycle sampling
  task automatic sample_cycle();
    for (int unsigned port = 0; port < PORTS; port++) begin
      handshake_seen[port] = s_axis_tvalid[port] && s_axis_tready[port];
      if (handshake_seen[port] && driver_beat[port] == 0 && driver_frame[port] != null) begin
        driver_frame[port].start = ingress_pbuf_wr_addr[port];
        in_flight[port].push_back(driver_frame[port]);
      end
      if (s_axis_tready[port] && (!pipe_en || !init_done || !model_run)) begin
        report($sformatf("port %0d tready high while frozen, before init_done or after reset", port
               ));
      end
    end
    ctrl_handshake_seen = ctrl_ingress_maint_valid && ingress_ctrl_maint_ready;
    timebase_handshake_seen = timebase_ingress_maint_valid && ingress_timebase_maint_ready;
    element_handshake_seen = feedback_ingress_valid && ingress_feedback_ready;
    if (element_handshake_seen) begin
      elements_taken.push_back(feedback_ingress_element);
    end
    scoreboard_cycle();
    element_scoreboard_cycle();
    model_cycle();
    model_run = 1'b1;
  endtask

  initial begin
    #1;
    forever begin
      @(negedge clk);
      cycle_count++;
      if (!rst_n) begin
        if (s_axis_tready !== '0 || ingress_ctrl_maint_ready !== 1'b0 ||
            ingress_timebase_maint_ready !== 1'b0 || ingress_feedback_ready !== 1'b0 ||
            ingress_parser_ctrl_s0.valid !== 1'b0) begin
          report("ready or s0 valid high in reset");
        end
        model_reset();
      end else begin
        sample_cycle();
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset lands 3 ns into a cycle in which nothing new is driven
  task automatic apply_reset();
    #2;
    rst_n = 1'b0;
    realigner_ingress_pbuf_rd_ptr = '0;
    reset_count++;
    abort_sources();
    repeat (1 + random_below(3)) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycles_since_reset = 0;
    init_delay = chance(30) ? 0 : random_below(40);
    force_first_beat = 1'b1;
    for (int unsigned port = 0; port < PORTS; port++) begin
      handshake_seen[port] = 1'b0;
    end
    ctrl_handshake_seen = 1'b0;
    timebase_handshake_seen = 1'b0;
    element_handshake_seen = 1'b0;
    force_element = 1'b1;
    ctrl_ingress_maint_valid = 1'b0;
    timebase_ingress_maint_valid = 1'b0;
    drive_cycle();
  endtask

  task automatic new_phase(input bit saturate);
    saturation = saturate;
    pipe_en_percent = chance(25) ?
        100 : (chance(30) ? 50 + random_below(50) : 90 + random_below(11));
    for (int unsigned port = 0; port < PORTS; port++) begin
      gap_percent[port] = (saturate || chance(40)) ? 0 : random_below(60);
    end
    frame_mix = random_below(80);
    carrier_span = chance(50) ? 1 + random_below(4) : CARRIERS;
    maint_percent = random_below(100);
    free_latency = PIPE_DEPTH + random_below(12);
    free_stalled = !saturate && chance(10);
    element_percent = saturate ? 100 : chance(25) ? 0 : chance(25) ? 100 : random_below(30);
  endtask

  initial begin
    int unsigned reset_at[RESETS];

    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    random_state = seed_value ^ 64'h9e37_79b9_7f4a_7c15;
    if (random_state == 0) begin
      random_state = 64'h1;
    end

    error_count = 0;
    cycle_count = 0;
    short_frames = 0;
    long_frames = 0;
    tiny_frames = 0;
    beats_written = 0;
    lent_slots = 0;
    owner_conflicts = 0;
    maint_taken = '{0, 0};
    maint_contended = 0;
    pbuf_full_cycles = 0;
    credit_waits = 0;
    bank_flips = 0;
    shadow_writes = 0;
    reset_count = 0;
    first_cycle_frames = 0;
    frozen_cycles = 0;
    maint_slot_bubbles = 0;
    next_frame_id = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      frames_started[port] = 0;
      frames_admitted[port] = 0;
      frames_discarded[port] = 0;
      driver_frame[port] = null;
      driver_beat[port] = 0;
      driver_presenting[port] = 1'b0;
      handshake_seen[port] = 1'b0;
    end
    ctrl_handshake_seen = 1'b0;
    timebase_handshake_seen = 1'b0;
    generating = 1'b1;
    force_first_beat = 1'b0;
    table_state = TABLE_OPEN;
    table_wait = 0;
    last_cycle_enabled = 1'b0;
    elements_offered = 0;
    elements_entered = 0;
    elements_discarded = 0;
    feedback_slots_taken = 0;
    feedback_slots_owned = 0;
    feedback_slots_lent = 0;
    free_slots_taken = 0;
    element_init_waits = 0;
    element_frozen_waits = 0;
    saturated_frames = 0;
    saturated_low_share = 0;
    element_handshake_seen = 1'b0;
    force_element = 1'b0;
    feedback_ingress_valid = 1'b0;
    feedback_ingress_element = '0;
    saturation = 1'b0;
    model_reset();
    new_phase(1'b0);

    for (int unsigned index = 0; index < RESETS; index++) begin
      reset_at[index] = (index + 1) * CYCLES / (RESETS + 1) + random_below(CYCLES / 20);
    end

    // both banks start equal and fully written
    ctrl_ingress_bank = 1'b0;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      ctrl_ingress_carrier_table[0][carrier] = random_carrier_entry();
    end
    ctrl_ingress_carrier_table[1] = ctrl_ingress_carrier_table[0];

    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    ctrl_ingress_maint_valid = 1'b0;
    ctrl_ingress_maint = '0;
    timebase_ingress_maint_valid = 1'b0;
    timebase_ingress_maint = '0;
    realigner_ingress_pbuf_rd_ptr = '0;
    pipe_en = 1'b1;
    init_done = 1'b0;
    tod = '0;
    init_delay = 20;
    cycles_since_reset = 0;

    // a falling edge at time zero resets every flop whatever its random start
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    force_element = 1'b1;
    drive_cycle();

    // a due reset waits until both ports are inside a frame past its first beat
    reset_due = 1'b0;
    for (int unsigned cycle = 1; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle % 3000 == 0) begin
        new_phase(cycle / 3000 == SATURATION_PHASE);
      end
      for (int unsigned index = 0; index < RESETS; index++) begin
        if (cycle == reset_at[index]) begin
          reset_due = 1'b1;
        end
      end
      if (reset_due && driver_frame[0] != null && driver_frame[1] != null &&
          driver_beat[0] > 0 && driver_beat[1] > 0) begin
        reset_due = 1'b0;
        apply_reset();
      end else begin
        drive_cycle();
      end
    end

    // drain: no new frames or elements, everything started must be admitted
    generating = 1'b0;
    saturation = 1'b0;
    pipe_en_percent = 100;
    free_stalled = 1'b0;
    for (int unsigned cycle = 0; cycle < DRAIN_LIMIT; cycle++) begin
      @(posedge clk);
      #1;
      drive_cycle();
      if (driver_frame[0] == null && driver_frame[1] == null && in_flight[0].size() == 0 &&
          in_flight[1].size() == 0 && !feedback_ingress_valid && elements_taken.size() == 0) begin
        break;
      end
    end
    repeat (4) @(posedge clk);
    #1;

    for (int unsigned port = 0; port < PORTS; port++) begin
      if (frames_admitted[port] + frames_discarded[port] != frames_started[port]) begin
        report($sformatf(
               "port %0d started %0d frames, admitted %0d, discarded by reset %0d",
               port,
               frames_started[port],
               frames_admitted[port],
               frames_discarded[port]
               ));
      end
    end

    if (elements_entered + elements_discarded != elements_offered) begin
      report($sformatf(
             "%0d elements offered, %0d entered s0, %0d dropped by reset",
             elements_offered,
             elements_entered,
             elements_discarded
             ));
    end

    if (error_count == 0 && reset_count == RESETS && lent_slots > 0 && owner_conflicts > 0 &&
        feedback_slots_taken > 0 && feedback_slots_owned > 0 && feedback_slots_lent > 0 &&
        free_slots_taken > 0 && element_init_waits > 0 && element_frozen_waits > 0 &&
        saturated_frames > 10 && elements_entered > 1000 &&
        maint_taken[0] > 0 && maint_taken[1] > 0 && maint_contended > 0 &&
        pbuf_full_cycles > 0 && credit_waits > 0 && bank_flips > 0 && tiny_frames > 0 &&
        first_cycle_frames == PORTS * RESETS && frames_admitted[0] > 1000 &&
        frames_admitted[1] > 1000) begin
      $display(
          "PASS ingress seed=%0d cycles=%0d frames=%0d/%0d short=%0d long=%0d tiny=%0d beats=%0d lent=%0d conflicts=%0d credit_waits=%0d maint=%0d/%0d contended=%0d bubbles=%0d pbuf_full=%0d bank_flips=%0d frozen=%0d resets=%0d discarded=%0d/%0d elements=%0d feedback_slots=%0d/%0d/%0d free_slots=%0d init_waits=%0d frozen_waits=%0d saturated_frames=%0d",
          seed_value, cycle_count, frames_admitted[0], frames_admitted[1], short_frames,
          long_frames, tiny_frames, beats_written, lent_slots, owner_conflicts, credit_waits,
          maint_taken[0], maint_taken[1], maint_contended, maint_slot_bubbles, pbuf_full_cycles,
          bank_flips, frozen_cycles, reset_count, frames_discarded[0], frames_discarded[1],
          elements_entered, feedback_slots_taken, feedback_slots_owned, feedback_slots_lent,
          free_slots_taken, element_init_waits, element_frozen_waits, saturated_frames);
      $finish;
    end else begin
      $display(
          "FAIL ingress seed=%0d errors=%0d frames=%0d/%0d lent=%0d conflicts=%0d maint=%0d/%0d contended=%0d pbuf_full=%0d credit_waits=%0d bank_flips=%0d tiny=%0d first_cycle=%0d resets=%0d elements=%0d feedback_slots=%0d/%0d/%0d free_slots=%0d init_waits=%0d frozen_waits=%0d saturated_frames=%0d low_share=%0d",
          seed_value, error_count, frames_admitted[0], frames_admitted[1], lent_slots,
          owner_conflicts, maint_taken[0], maint_taken[1], maint_contended, pbuf_full_cycles,
          credit_waits, bank_flips, tiny_frames, first_cycle_frames, reset_count, elements_entered,
          feedback_slots_taken, feedback_slots_owned, feedback_slots_lent, free_slots_taken,
          element_init_waits, element_frozen_waits, saturated_frames, saturated_low_share);
      $fatal(1, "ingress failed");
    end
  end

endmodule
