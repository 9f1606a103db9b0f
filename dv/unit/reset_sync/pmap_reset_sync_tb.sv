module pmap_reset_sync_tb;

  localparam int unsigned VARIANTS = 2;
  localparam int unsigned VARIANT_STAGES[VARIANTS] = '{2, 3};
  localparam int unsigned RANDOM_EPISODES = 300;
  localparam int unsigned MIN_EVENTS = 20;
  localparam realtime HALF_PERIOD = 5.0;
  localparam realtime PERIOD = 2 * HALF_PERIOD;

  logic                clk;
  logic                clock_running;
  /* verilator lint_off SYNCASYNCNET */
  logic                rst_n_in;
  /* verilator lint_on SYNCASYNCNET */
  logic [VARIANTS-1:0] rst_n_out;
  logic [VARIANTS-1:0] rst_n_sample;

  for (genvar variant = 0; variant < VARIANTS; variant++) begin : g_variant
    pmap_reset_sync #(
        .STAGES(VARIANT_STAGES[variant])
    ) u_dut (
        .clk         (clk),
        .rst_n_in    (rst_n_in),
        .rst_n_out   (rst_n_out[variant]),
        .rst_n_sample(rst_n_sample[variant])
    );
  end

  // reference model: edges seen since the last release, and the output each edge saw
  int unsigned                    release_edges;
  logic            [VARIANTS-1:0] sample_model;
  bit                             sample_known;
  bit                             checking;

  int unsigned                    error_count;
  int unsigned                    check_count;
  int unsigned                    release_count;
  int unsigned                    early_assert_count;
  int unsigned                    stopped_clock_count;

  longint unsigned                random_state;

  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return 32'((next_random() >> 32) % 64'(limit));
  endfunction

  function automatic logic [VARIANTS-1:0] expected_outputs();
    logic [VARIANTS-1:0] expected;
    for (int unsigned variant = 0; variant < VARIANTS; variant++) begin
      expected[variant] = rst_n_in && (release_edges >= VARIANT_STAGES[variant]);
    end
    return expected;
  endfunction

  // clock with a stop control
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD);
      if (clock_running) begin
        clk = ~clk;
      end
    end
  end

  // reset changes never land on a clock edge, so the two processes never race
  /* verilator lint_off BLKSEQ */
  initial begin
    release_edges = 0;
    sample_known  = 1'b0;
  end

  always @(negedge rst_n_in) begin
    release_edges = 0;
  end

  always @(posedge clk) begin
    sample_model = expected_outputs();
    sample_known = 1'b1;
    if (!rst_n_in) begin
      release_edges = 0;
    end else begin
      release_edges++;
    end
  end
  /* verilator lint_on BLKSEQ */

  // sampling on the half nanosecond, never on a clock or reset edge
  initial begin
    #0.5;
    forever begin
      if (checking) begin
        check_count++;
        if (rst_n_out !== expected_outputs()) begin
          error_count++;
          if (error_count <= 10) begin
            $display("reset_sync: at %0t out %b expected %b (in %b, edges %0d)", $time, rst_n_out,
                     expected_outputs(), rst_n_in, release_edges);
          end
        end
        if (sample_known && rst_n_sample !== sample_model) begin
          error_count++;
          if (error_count <= 10) begin
            $display("reset_sync: at %0t sample %b expected %b", $time, rst_n_sample, sample_model);
          end
        end
      end
      #1.0;
    end
  end

  // reset changes land 0.2 ns after a whole nanosecond that is not a clock edge
  task automatic wait_to_phase();
    int unsigned phase;
    phase = 1 + random_below(8);
    if (phase >= 5) begin
      phase++;
    end
    @(posedge clk);
    repeat (phase) #1.0;
    #0.2;
  endtask

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic assert_reset();
    if (&rst_n_out) begin
      release_count++;
    end
    if (rst_n_in && release_edges < VARIANT_STAGES[VARIANTS-1]) begin
      early_assert_count++;
    end
    rst_n_in = 1'b0;
  endtask

  initial begin
    longint unsigned seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    random_state = seed_value ^ 64'h9e37_79b9_7f4a_7c15;
    if (random_state == 0) begin
      random_state = 64'h1;
    end

    error_count = 0;
    check_count = 0;
    release_count = 0;
    early_assert_count = 0;
    stopped_clock_count = 0;
    checking = 1'b0;
    clock_running = 1'b1;

    // power up in reset
    rst_n_in = 1'b1;
    #0.2;
    rst_n_in = 1'b0;
    checking = 1'b1;
    run_cycles(3);

    // random episodes: release, run, assert at any phase, hold
    for (int unsigned episode = 0; episode < RANDOM_EPISODES; episode++) begin
      wait_to_phase();
      rst_n_in = 1'b1;
      run_cycles(random_below(7));
      wait_to_phase();
      assert_reset();
      if (random_below(4) == 0) begin
        #(0.2);
        rst_n_in = 1'b1;
        run_cycles(1);
        wait_to_phase();
        assert_reset();
      end
      run_cycles(random_below(3));
    end

    // stopped clock: assertion must still reach the output
    for (int unsigned episode = 0; episode < 4; episode++) begin
      wait_to_phase();
      rst_n_in = 1'b1;
      run_cycles(VARIANT_STAGES[VARIANTS-1] + 1);
      wait_to_phase();
      clock_running = 1'b0;
      #(3 * PERIOD + 0.1);
      if (&rst_n_out) begin
        stopped_clock_count++;
      end
      assert_reset();
      #(3 * PERIOD);
      rst_n_in = 1'b1;
      #(3 * PERIOD);
      clock_running = 1'b1;
      run_cycles(VARIANT_STAGES[VARIANTS-1] + 2);
      wait_to_phase();
      assert_reset();
      run_cycles(2);
    end

    checking = 1'b0;
    if (error_count == 0 && release_count >= MIN_EVENTS && early_assert_count >= MIN_EVENTS &&
        stopped_clock_count == 4) begin
      $display(
          "PASS reset_sync seed=%0d checks=%0d releases=%0d early_asserts=%0d stopped_clock=%0d",
          seed_value, check_count, release_count, early_assert_count, stopped_clock_count);
      $finish;
    end else begin
      $display(
          "FAIL reset_sync seed=%0d errors=%0d checks=%0d releases=%0d early_asserts=%0d stopped_clock=%0d",
          seed_value, error_count, check_count, release_count, early_assert_count,
          stopped_clock_count);
      $fatal(1, "reset_sync failed");
    end
  end

endmodule
