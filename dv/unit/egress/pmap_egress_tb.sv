module pmap_egress_tb;
  import pmap_pkg::*;

  localparam int unsigned CYCLES = 100_000;
  localparam int unsigned RESETS = 3;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned ENABLE_FILL_LIMIT = 1;
  localparam int unsigned MIN_BEATS = 15_000;

  typedef struct packed {
    axis_user_out_t user;
    beat_t          beat;
  } egress_word_t;

  // dut
  logic                                            clk;
  logic                                            rst_n;
  logic           [         PORTS-1:0]             realigner_egress_valid;
  beat_t          [         PORTS-1:0]             realigner_egress_beat;
  axis_user_out_t [         PORTS-1:0]             realigner_egress_user;
  logic           [         PORTS-1:0]             m_axis_tvalid;
  logic           [         PORTS-1:0]             m_axis_tready;
  logic           [         PORTS-1:0][DATA_W-1:0] m_axis_tdata;
  logic           [         PORTS-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic           [         PORTS-1:0]             m_axis_tlast;
  axis_user_out_t [         PORTS-1:0]             m_axis_tuser;
  logic           [PIPE_EN_COPIES-1:0]             egress_pipe_en;

  pmap_egress u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .realigner_egress_valid(realigner_egress_valid),
      .realigner_egress_beat (realigner_egress_beat),
      .realigner_egress_user (realigner_egress_user),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tkeep          (m_axis_tkeep),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .egress_pipe_en        (egress_pipe_en)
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

  function automatic egress_word_t random_word();
    egress_word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W / 64; chunk++) begin
      word.beat.data[chunk*64+:64] = next_random();
    end
    word.beat.keep = KEEP_W'(next_random());
    word.beat.last = 1'(next_random());
    word.user = axis_user_out_t'({next_random(), next_random()});
    return word;
  endfunction

  function automatic egress_word_t presented(input int unsigned port);
    egress_word_t word;
    word.beat.data = m_axis_tdata[port];
    word.beat.keep = m_axis_tkeep[port];
    word.beat.last = m_axis_tlast[port];
    word.user = m_axis_tuser[port];
    return word;
  endfunction

  // reference: every beat handed over and not yet taken, in order
  egress_word_t    expected          [PORTS] [$];
  egress_word_t    previous_word     [PORTS];
  bit              previous_stalled  [PORTS];
  bit              expected_pipe_en;

  int unsigned     error_count;
  int unsigned     cycle_count;
  int unsigned     beats_in          [PORTS];
  int unsigned     beats_out         [PORTS];
  int unsigned     fall_through      [PORTS];
  int unsigned     stalled_cycles    [PORTS];
  int unsigned     max_fill          [PORTS];
  int unsigned     frozen_cycles;
  int unsigned     enable_samples;
  int unsigned     reset_count;
  int unsigned     first_cycle_beats;
  longint unsigned seed_value;

  task automatic report(input string message);
    error_count++;
    if (error_count <= 20) begin
      $display("egress: cycle %0d: %s", cycle_count, message);
    end
  endtask

  task automatic model_reset();
    for (int unsigned port = 0; port < PORTS; port++) begin
      expected[port].delete();
      previous_stalled[port] = 1'b0;
    end
    expected_pipe_en = 1'b1;
  endtask

  // checks before the edge, then the model takes the edge
  task automatic check_and_advance();
    bit all_below;
    all_below = 1'b1;

    if (egress_pipe_en !== {PIPE_EN_COPIES{expected_pipe_en}}) begin
      report($sformatf("pipe_en %b expected %b", egress_pipe_en, expected_pipe_en));
    end
    if (!expected_pipe_en) begin
      frozen_cycles++;
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      bit           arrival;
      bit           want_valid;
      egress_word_t want;
      egress_word_t seen;

      arrival = realigner_egress_valid[port];
      want_valid = (expected[port].size() != 0) || arrival;
      seen = presented(port);
      if (expected[port].size() > SKID_DEPTH) begin
        report($sformatf("port %0d holds %0d beats", port, expected[port].size()));
      end
      if (expected[port].size() > max_fill[port]) begin
        max_fill[port] = expected[port].size();
      end
      if (expected[port].size() > ENABLE_FILL_LIMIT) begin
        all_below = 1'b0;
      end

      if (m_axis_tvalid[port] !== want_valid) begin
        report($sformatf("port %0d tvalid %b expected %b", port, m_axis_tvalid[port], want_valid));
      end else if (want_valid) begin
        want = (expected[port].size() != 0) ? expected[port][0] : realigner_egress_beat_word(port);
        if (seen !== want) begin
          report($sformatf(
                 "port %0d presents the wrong beat (%0d queued)", port, expected[port].size()));
        end
        if (expected[port].size() == 0) begin
          fall_through[port]++;
        end
      end

      // data held under backpressure
      if (previous_stalled[port] && (!m_axis_tvalid[port] || (seen !== previous_word[port]))) begin
        report($sformatf("port %0d beat changed or dropped under backpressure", port));
      end
      previous_stalled[port] = m_axis_tvalid[port] && !m_axis_tready[port];
      previous_word[port] = seen;
      if (previous_stalled[port]) begin
        stalled_cycles[port]++;
      end

      // edge
      if (arrival) begin
        expected[port].push_back(realigner_egress_beat_word(port));
        beats_in[port]++;
      end
      if (m_axis_tvalid[port] && m_axis_tready[port]) begin
        void'(expected[port].pop_front());
        beats_out[port]++;
      end
    end

    expected_pipe_en = all_below;
  endtask

  function automatic egress_word_t realigner_egress_beat_word(input int unsigned port);
    egress_word_t word;
    word.beat = realigner_egress_beat[port];
    word.user = realigner_egress_user[port];
    return word;
  endfunction

  // a random start value of the clock may give an edge at time zero
  initial begin
    #1;
    forever begin
      @(negedge clk);
      cycle_count++;
      if (!rst_n) begin
        model_reset();
        if (m_axis_tvalid !== '0 && realigner_egress_valid === '0) begin
          report("tvalid high in reset with no arrival");
        end
      end else begin
        check_and_advance();
      end
    end
  end

  // the enable is a register output: sample it at several points of each cycle
  logic [PIPE_EN_COPIES-1:0] enable_at_edge;

  initial
    forever begin
      @(posedge clk);
      #0.5;
      enable_at_edge = egress_pipe_en;
      for (int unsigned sample = 0; sample < 4; sample ++) begin
        #2;
        if (rst_n) begin
          enable_samples++;
          if (egress_pipe_en !== enable_at_edge) begin
            report("pipe_en changed between clock edges");
          end
        end
      end
    end

  // stimulus
  int unsigned arrival_percent;
  int unsigned ready_percent           [PORTS];
  bit          first_cycle_after_reset;

  task automatic drive_arrivals();
    for (int unsigned port = 0; port < PORTS; port++) begin
      egress_word_t word;
      word = random_word();
      realigner_egress_valid[port] = egress_pipe_en[0] &&
          (chance(arrival_percent) || first_cycle_after_reset);
      realigner_egress_beat[port] = word.beat;
      realigner_egress_user[port] = word.user;
      if (first_cycle_after_reset && realigner_egress_valid[port]) begin
        first_cycle_beats++;
      end
    end
    first_cycle_after_reset = 1'b0;
  endtask

  // tready moves twice inside the cycle before it settles
  task automatic drive_ready_with_glitches();
    m_axis_tready = PORTS'(next_random());
    #1.5;
    m_axis_tready = ~m_axis_tready;
    #1.5;
    for (int unsigned port = 0; port < PORTS; port++) begin
      m_axis_tready[port] = chance(ready_percent[port]);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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
    frozen_cycles = 0;
    enable_samples = 0;
    reset_count = 0;
    first_cycle_beats = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      beats_in[port] = 0;
      beats_out[port] = 0;
      fall_through[port] = 0;
      stalled_cycles[port] = 0;
      max_fill[port] = 0;
      ready_percent[port] = 100;
    end
    arrival_percent = 60;
    first_cycle_after_reset = 1'b0;
    model_reset();

    for (int unsigned index = 0; index < RESETS; index++) begin
      reset_at[index] = (index + 1) * CYCLES / (RESETS + 1) + random_below(CYCLES / 20);
    end

    // a falling edge at time zero resets every flop whatever its random start
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    realigner_egress_valid = '0;
    realigner_egress_beat = '0;
    realigner_egress_user = '0;
    m_axis_tready = '0;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    first_cycle_after_reset = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        arrival_percent = chance(20) ? 100 : random_below(101);
        for (int unsigned port = 0; port < PORTS; port++) begin
          case (random_below(
              4
          ))
            0: ready_percent[port] = 100;
            1: ready_percent[port] = random_below(15);
            default: ready_percent[port] = random_below(101);
          endcase
        end
      end

      for (int unsigned index = 0; index < RESETS; index++) begin
        if (cycle == reset_at[index]) begin
          #2;
          rst_n = 1'b0;
          realigner_egress_valid = '0;
          reset_count++;
          repeat (1 + random_below(3)) @(posedge clk);
          #1;
          realigner_egress_valid = '0;
          rst_n = 1'b1;
          first_cycle_after_reset = 1'b1;
        end
      end

      drive_arrivals();
      drive_ready_with_glitches();
      @(posedge clk);
      #1;
    end

    if (error_count == 0 && beats_out[0] >= MIN_BEATS && beats_out[1] >= MIN_BEATS &&
        fall_through[0] > 0 && fall_through[1] > 0 && max_fill[0] == ENABLE_FILL_LIMIT + 2 &&
        max_fill[1] == ENABLE_FILL_LIMIT + 2 && frozen_cycles > 0 &&
        first_cycle_beats == PORTS * (RESETS + 1) && reset_count == RESETS) begin
      $display(
          "PASS egress seed=%0d cycles=%0d beats_out=%0d/%0d fall_through=%0d/%0d stalled=%0d/%0d max_fill=%0d/%0d frozen=%0d enable_samples=%0d resets=%0d",
          seed_value, cycle_count, beats_out[0], beats_out[1], fall_through[0], fall_through[1],
          stalled_cycles[0], stalled_cycles[1], max_fill[0], max_fill[1], frozen_cycles,
          enable_samples, reset_count);
      $finish;
    end else begin
      $display(
          "FAIL egress seed=%0d errors=%0d beats_out=%0d/%0d fall_through=%0d/%0d max_fill=%0d/%0d frozen=%0d first_cycle_beats=%0d",
          seed_value, error_count, beats_out[0], beats_out[1], fall_through[0], fall_through[1],
          max_fill[0], max_fill[1], frozen_cycles, first_cycle_beats);
      $fatal(1, "egress failed");
    end
  end

endmodule
