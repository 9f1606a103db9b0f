module pmap_feedback_tb;
  import pmap_pkg::*;

  localparam int unsigned PHASE_CYCLES = 12_000;
  localparam int unsigned RESETS = 4;
  localparam int unsigned STALL_CYCLES = 5_000;
  localparam int unsigned MIN_ELEMENTS = 10_000;

  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_TX_STALL,
    PHASE_RX_FULL,
    PHASE_FROZEN,
    PHASE_BURSTS,
    PHASES
  } phase_e;

  // dut
  logic                          clk;
  logic                          rst_n;
  logic                          pipe_en;
  logic                          s_fb_axis_tvalid;
  logic                          s_fb_axis_tready;
  logic               [FB_W-1:0] s_fb_axis_tdata;
  logic                          m_fb_axis_tvalid;
  logic                          m_fb_axis_tready;
  logic               [FB_W-1:0] m_fb_axis_tdata;
  logic                          feedback_ingress_valid;
  fb_element_t                   feedback_ingress_element;
  logic                          ingress_feedback_ready;
  logic                          ctx_feedback_valid;
  fb_element_t                   ctx_feedback_element;
  global_count_mask_t            feedback_ctrl_count;

  pmap_feedback u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_en                 (pipe_en),
      .s_fb_axis_tvalid        (s_fb_axis_tvalid),
      .s_fb_axis_tready        (s_fb_axis_tready),
      .s_fb_axis_tdata         (s_fb_axis_tdata),
      .m_fb_axis_tvalid        (m_fb_axis_tvalid),
      .m_fb_axis_tready        (m_fb_axis_tready),
      .m_fb_axis_tdata         (m_fb_axis_tdata),
      .feedback_ingress_valid  (feedback_ingress_valid),
      .feedback_ingress_element(feedback_ingress_element),
      .ingress_feedback_ready  (ingress_feedback_ready),
      .ctx_feedback_valid      (ctx_feedback_valid),
      .ctx_feedback_element    (ctx_feedback_element),
      .feedback_ctrl_count     (feedback_ctrl_count)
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

  // Every field is random, so reserved bits and cid_high are set about half the time. Reserved
  // kind and mode codes come at the given rate.
  function automatic fb_element_t random_element(input int unsigned reserved_percent);
    fb_element_t element;
    element = fb_element_t'(next_random());
    if (!chance(reserved_percent)) begin
      if (element.kind == FB_KIND_RESERVED) begin
        element.kind = fb_kind_e'(random_below(3));
      end
      if (element.mode == FB_MODE_RESERVED) begin
        element.mode = fb_mode_e'(random_below(3));
      end
    end else if (chance(50)) begin
      element.kind = FB_KIND_RESERVED;
    end else begin
      element.mode = FB_MODE_RESERVED;
    end
    return element;
  endfunction

  // reference, written from the unit's rules
  fb_element_t        model_in              [              $];
  fb_element_t        model_out             [              $];
  global_count_mask_t expected_count;
  longint unsigned    model_total           [GLOBAL_COUNTERS];
  longint unsigned    seen_total            [GLOBAL_COUNTERS];

  int unsigned        error_count;
  int unsigned        cycle_count;
  int unsigned        rx_accepted;
  int unsigned        rx_reserved;
  int unsigned        ingress_taken;
  int unsigned        tx_pushed;
  int unsigned        tx_sent;
  int unsigned        tx_dropped;
  int unsigned        tx_sent_frozen;
  int unsigned        rx_full_cycles;
  int unsigned        max_in_fill;
  int unsigned        max_out_fill;
  int unsigned        longest_tx_stall;
  int unsigned        tx_stall_run;
  int unsigned        stall_drops;
  int unsigned        reset_count;
  int unsigned        resets_with_both_full;
  int unsigned        first_cycle_transfers;
  bit                 first_cycle;
  longint unsigned    seed_value;

  task automatic report(input string message);
    error_count++;
    if (error_count <= 20) begin
      $display("feedback: cycle %0d: %s", cycle_count, message);
    end
  endtask

  // the count mask of the last cycle before reset is cleared before it is seen
  task automatic model_reset();
    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      model_total[index] -= longint'(expected_count[index]);
    end
    model_in.delete();
    model_out.delete();
    expected_count = '0;
  endtask

  function automatic fb_element_t as_stored(input fb_element_t element);
    fb_element_t stored;
    stored = element;
    stored.reserved = '0;
    return stored;
  endfunction

  function automatic global_counter_e rx_counter(input fb_kind_e kind);
    case (kind)
      FB_ACK:  return GCNT_FB_RX_ACK;
      FB_NACK: return GCNT_FB_RX_NACK;
      default: return GCNT_FB_RX_STATIC_NACK;
    endcase
  endfunction

  function automatic global_counter_e tx_counter(input fb_kind_e kind);
    case (kind)
      FB_ACK:  return GCNT_FB_TX_ACK;
      FB_NACK: return GCNT_FB_TX_NACK;
      default: return GCNT_FB_TX_STATIC_NACK;
    endcase
  endfunction

  // compare outputs before the edge, then take the edge in the model
  task automatic check_and_advance();
    global_count_mask_t next_count;
    bit                 want_ready;
    bit                 out_full;
    fb_element_t        rx_element;
    fb_element_t        tx_element;

    next_count = '0;
    want_ready = model_in.size() < FB_IN_DEPTH;
    out_full   = model_out.size() == FB_OUT_DEPTH;
    rx_element = fb_element_t'(s_fb_axis_tdata);

    // outputs
    if (s_fb_axis_tready !== want_ready) begin
      report($sformatf(
             "s_fb tready %b expected %b (%0d held)", s_fb_axis_tready, want_ready, model_in.size()
             ));
    end
    if (feedback_ingress_valid !== (model_in.size() != 0)) begin
      report($sformatf("ingress valid %b with %0d held", feedback_ingress_valid, model_in.size()));
    end else if (feedback_ingress_valid && (feedback_ingress_element !== model_in[0])) begin
      report($sformatf("ingress offered %h expected %h", feedback_ingress_element, model_in[0]));
    end
    if (m_fb_axis_tvalid !== (model_out.size() != 0)) begin
      report($sformatf("m_fb tvalid %b with %0d held", m_fb_axis_tvalid, model_out.size()));
    end else if (m_fb_axis_tvalid && (m_fb_axis_tdata !== model_out[0])) begin
      report($sformatf("m_fb sent %h expected %h", m_fb_axis_tdata, model_out[0]));
    end
    if (feedback_ctrl_count !== expected_count) begin
      report($sformatf("count mask %h expected %h", feedback_ctrl_count, expected_count));
    end
    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      seen_total[index] += longint'(feedback_ctrl_count[index] === 1'b1);
    end

    if (model_in.size() > max_in_fill) begin
      max_in_fill = model_in.size();
    end
    if (model_out.size() > max_out_fill) begin
      max_out_fill = model_out.size();
    end
    if (s_fb_axis_tvalid && !want_ready) begin
      rx_full_cycles++;
    end

    // a transfer in the first cycle after reset
    if (first_cycle && s_fb_axis_tvalid && want_ready) begin
      first_cycle_transfers++;
    end
    first_cycle = 1'b0;

    // ingress side; the pop uses the offer before this cycle's arrival
    if (model_in.size() != 0 && ingress_feedback_ready) begin
      void'(model_in.pop_front());
      ingress_taken++;
    end
    if (s_fb_axis_tvalid && want_ready) begin
      if ((rx_element.kind == FB_KIND_RESERVED) || (rx_element.mode == FB_MODE_RESERVED)) begin
        next_count[GCNT_FB_IGNORE_RESERVED] = 1'b1;
        rx_reserved++;
      end else begin
        next_count[rx_counter(rx_element.kind)] = 1'b1;
        model_in.push_back(as_stored(rx_element));
        rx_accepted++;
      end
    end

    // output side; a full fifo drops whatever leaves in the same cycle
    if (model_out.size() != 0 && m_fb_axis_tready) begin
      tx_element = model_out.pop_front();
      if (tx_element.kind != FB_KIND_RESERVED) begin
        next_count[tx_counter(tx_element.kind)] = 1'b1;
      end
      tx_sent++;
      if (!pipe_en) begin
        tx_sent_frozen++;
      end
    end
    if (pipe_en && ctx_feedback_valid) begin
      if (out_full) begin
        next_count[GCNT_FB_TX_DROP] = 1'b1;
        tx_dropped++;
        if (!m_fb_axis_tready) begin
          stall_drops++;
        end
      end else begin
        tx_element = ctx_feedback_element;
        tx_element.reserved = '0;
        tx_element.cid_high = 1'b0;
        model_out.push_back(tx_element);
        tx_pushed++;
      end
    end

    if (m_fb_axis_tready) begin
      tx_stall_run = 0;
    end else begin
      tx_stall_run++;
      if (tx_stall_run > longest_tx_stall) begin
        longest_tx_stall = tx_stall_run;
      end
    end

    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      model_total[index] += longint'(next_count[index]);
    end
    expected_count = next_count;
  endtask

  initial begin
    #1;
    forever begin
      @(negedge clk);
      cycle_count++;
      if (!rst_n) begin
        model_reset();
        if (s_fb_axis_tready !== 1'b0 || m_fb_axis_tvalid !== 1'b0 ||
            feedback_ingress_valid !== 1'b0 || feedback_ctrl_count !== '0) begin
          report("ready, valid or count mask high in reset");
        end
      end else begin
        check_and_advance();
      end
    end
  end

  // stimulus
  phase_e      phase;
  int unsigned rx_valid_percent;
  int unsigned ingress_ready_percent;
  int unsigned tx_valid_percent;
  int unsigned tx_ready_percent;
  int unsigned enable_percent;
  int unsigned reserved_percent;
  int unsigned frozen_run;
  int unsigned burst_run;

  task automatic choose_rates();
    rx_valid_percent = random_below(101);
    ingress_ready_percent = random_below(101);
    tx_valid_percent = random_below(101);
    tx_ready_percent = chance(25) ? 100 : random_below(101);
    enable_percent = chance(30) ? 100 : 60 + random_below(41);
    reserved_percent = random_below(20);
  endtask

  task automatic drive_inputs();
    fb_element_t element;

    if (frozen_run != 0) begin
      frozen_run--;
      pipe_en = 1'b0;
    end else begin
      pipe_en = chance(enable_percent);
    end
    element = random_element(reserved_percent);
    s_fb_axis_tvalid = chance(rx_valid_percent) || first_cycle;
    s_fb_axis_tdata = FB_W'(element);
    ingress_feedback_ready = pipe_en && chance(ingress_ready_percent);
    ctx_feedback_valid = chance(tx_valid_percent) || first_cycle;
    ctx_feedback_element = fb_element_t'(next_random());
    m_fb_axis_tready = chance(tx_ready_percent);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Both fifos are given elements just before the reset, which then falls in mid-traffic.
  task automatic apply_reset();
    repeat (2 + random_below(
        4
    )) begin
      drive_inputs();
      pipe_en = 1'b1;
      s_fb_axis_tvalid = 1'b1;
      s_fb_axis_tdata = FB_W'(random_element(0));
      ingress_feedback_ready = 1'b0;
      ctx_feedback_valid = 1'b1;
      m_fb_axis_tready = 1'b0;
      @(posedge clk);
      #1;
    end
    drive_inputs();
    #1;
    if ((model_in.size() != 0) && (model_out.size() != 0)) begin
      resets_with_both_full++;
    end
    rst_n = 1'b0;
    reset_count++;
    repeat (1 + random_below(
        3
    )) begin
      drive_inputs();
      @(posedge clk);
    end
    #1;
    rst_n = 1'b1;
    first_cycle = 1'b1;
  endtask

  initial begin
    int unsigned reset_at[RESETS];
    bit          fail;

    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    random_state = seed_value ^ 64'h9e37_79b9_7f4a_7c15;
    if (random_state == 0) begin
      random_state = 64'h1;
    end

    error_count = 0;
    cycle_count = 0;
    rx_accepted = 0;
    rx_reserved = 0;
    ingress_taken = 0;
    tx_pushed = 0;
    tx_sent = 0;
    tx_dropped = 0;
    tx_sent_frozen = 0;
    rx_full_cycles = 0;
    max_in_fill = 0;
    max_out_fill = 0;
    longest_tx_stall = 0;
    tx_stall_run = 0;
    stall_drops = 0;
    reset_count = 0;
    resets_with_both_full = 0;
    first_cycle_transfers = 0;
    frozen_run = 0;
    burst_run = 0;
    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      model_total[index] = 0;
      seen_total[index]  = 0;
    end
    expected_count = '0;
    model_reset();
    choose_rates();

    // a reset falling edge at time zero clears every flop whatever its random start
    rst_n = 1'b1;
    first_cycle = 1'b0;
    #0.1;
    rst_n = 1'b0;
    drive_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    first_cycle = 1'b1;

    for (int unsigned index = 0; index < RESETS; index++) begin
      reset_at[index] = index * PHASE_CYCLES * int'(PHASES) / RESETS + PHASE_CYCLES / 2 +
          random_below(PHASE_CYCLES / 4);
    end

    for (int unsigned cycle = 0; cycle < PHASE_CYCLES * int'(PHASES); cycle++) begin
      phase = phase_e'(cycle / PHASE_CYCLES);
      if (cycle % 500 == 0) begin
        choose_rates();
      end

      case (phase)
        // the master holds tready low for thousands of cycles while elements keep coming
        PHASE_TX_STALL: begin
          tx_valid_percent = 50;
          tx_ready_percent = ((cycle % PHASE_CYCLES) < STALL_CYCLES) ? 0 : 100;
        end
        // the ingress takes nothing, so s_fb stays full with tvalid high
        PHASE_RX_FULL: begin
          rx_valid_percent = 100;
          ingress_ready_percent = ((cycle % PHASE_CYCLES) < STALL_CYCLES) ? 0 : 100;
        end
        // long frozen stretches; the output fifo still drains
        PHASE_FROZEN: begin
          if (frozen_run == 0 && chance(2)) begin
            frozen_run = 50 + random_below(400);
          end
          tx_ready_percent = 30;
        end
        // both sides at full rate, to fill and drain both fifos back to back
        PHASE_BURSTS: begin
          if (burst_run == 0) begin
            burst_run = 20 + random_below(100);
            rx_valid_percent = chance(50) ? 100 : 0;
            tx_valid_percent = chance(50) ? 100 : 0;
            ingress_ready_percent = chance(50) ? 100 : 5;
            tx_ready_percent = chance(50) ? 100 : 5;
          end
          burst_run--;
        end
        default: ;
      endcase

      fail = 1'b0;
      for (int unsigned index = 0; index < RESETS; index++) begin
        if (cycle == reset_at[index]) begin
          fail = 1'b1;
        end
      end
      if (fail) begin
        apply_reset();
      end

      drive_inputs();
      @(posedge clk);
      #1;
    end

    // the last count mask arrives one cycle after its transfer
    s_fb_axis_tvalid = 1'b0;
    ctx_feedback_valid = 1'b0;
    ingress_feedback_ready = 1'b0;
    m_fb_axis_tready = 1'b0;
    @(posedge clk);
    #1;
    @(posedge clk);
    #1;

    for (int unsigned index = 0; index < GLOBAL_COUNTERS; index++) begin
      if (seen_total[index] != model_total[index]) begin
        report($sformatf(
               "counter %0d counted %0d expected %0d", index, seen_total[index], model_total[index]
               ));
      end
    end

    if (error_count == 0 && tx_sent >= MIN_ELEMENTS && ingress_taken >= MIN_ELEMENTS &&
        rx_reserved > 0 && tx_dropped > 0 && stall_drops > 0 && longest_tx_stall >= STALL_CYCLES &&
        rx_full_cycles >= STALL_CYCLES - 100 && tx_sent_frozen > 0 &&
        max_in_fill == FB_IN_DEPTH && max_out_fill == FB_OUT_DEPTH &&
        reset_count == RESETS && resets_with_both_full == RESETS &&
        first_cycle_transfers == RESETS + 1) begin
      $display(
          "PASS feedback seed=%0d cycles=%0d accepted=%0d reserved=%0d taken=%0d pushed=%0d sent=%0d dropped=%0d (%0d in a %0d-cycle stall) sent_frozen=%0d full_cycles=%0d resets=%0d",
          seed_value, cycle_count, rx_accepted, rx_reserved, ingress_taken, tx_pushed, tx_sent,
          tx_dropped, stall_drops, longest_tx_stall, tx_sent_frozen, rx_full_cycles, reset_count);
      $finish;
    end else begin
      $display(
          "FAIL feedback seed=%0d errors=%0d taken=%0d sent=%0d reserved=%0d dropped=%0d stall_drops=%0d stall=%0d full_cycles=%0d sent_frozen=%0d max_fill=%0d/%0d resets=%0d/%0d first_cycle=%0d",
          seed_value, error_count, ingress_taken, tx_sent, rx_reserved, tx_dropped, stall_drops,
          longest_tx_stall, rx_full_cycles, tx_sent_frozen, max_in_fill, max_out_fill,
          resets_with_both_full, reset_count, first_cycle_transfers);
      $fatal(1, "feedback failed");
    end
  end

endmodule
