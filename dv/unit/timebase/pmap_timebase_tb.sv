module pmap_timebase_tb;
  import pmap_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned RESETS = 3;
  // the proof build sweeps four locations, so its 8-bit epoch wraps every 1,024 enabled cycles
`ifdef PMAP_PROOF
  localparam string BUILD = "proof";
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_SPAN = 20_000;
  localparam int unsigned MIN_EPOCH_WRAPS = 20;
`elsif PMAP_LAYOUT
  localparam string BUILD = "layout";
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_SPAN = CYCLES;
  localparam int unsigned MIN_EPOCH_WRAPS = 0;
`else
  localparam string BUILD = "full";
  localparam int unsigned CYCLES = 80_000;
  localparam int unsigned RESET_SPAN = CYCLES;
  localparam int unsigned MIN_EPOCH_WRAPS = 0;
`endif

  typedef logic [EPOCH_W:0] copy_word_t;

  typedef struct {
    bit          valid;
    int unsigned location;
    copy_word_t  entry;
  } visit_t;

  // dut
  logic                               clk;
  logic                               rst_n;
  logic                               pipe_en;
  epoch_t                             timebase_epoch;
  logic              [LOCATION_W-1:0] timebase_sweep_ptr;
  logic                               timebase_stash_visit_valid;
  logic              [   STASH_W-1:0] timebase_stash_visit_index;
  logic                               lookup_timebase_copy_wr_en;
  logic              [LOCATION_W-1:0] lookup_timebase_copy_wr_addr;
  copy_word_t                         lookup_timebase_copy_wr_data;
  logic                               timebase_lookup_visit_valid;
  logic              [LOCATION_W-1:0] timebase_lookup_visit_location;
  copy_word_t                         timebase_lookup_visit_entry;
  logic                               lookup_timebase_invalidate_valid;
  maint_t                             lookup_timebase_invalidate;
  logic                               timebase_lookup_invalidate_ready;
  logic                               timebase_ingress_maint_valid;
  maint_t                             timebase_ingress_maint;
  logic                               ingress_timebase_maint_ready;
  logic                               timebase_lookup_clear_valid;
  logic              [  BUCKET_W-1:0] timebase_lookup_clear_bucket;
  logic                               timebase_init_done;

  // every copy of the lookup's sweep-copy word carries the same value
  sweep_copy_words_t                  copy_words;

  assign copy_words = {(WAYS * WAY_WORD_COPIES) {lookup_timebase_copy_wr_data}};

  pmap_timebase u_dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .timebase_epoch                  (timebase_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
      .lookup_timebase_copy_wr_addr    (lookup_timebase_copy_wr_addr),
      .lookup_timebase_copy_wr_data    (copy_words),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
      .timebase_ingress_maint          (timebase_ingress_maint),
      .ingress_timebase_maint_ready    (ingress_timebase_maint_ready),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .timebase_init_done              (timebase_init_done)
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

  function automatic maint_t random_invalidate();
    maint_t request;
    request.op = MAINT_INVALIDATE;
    request.ctx_id = ctx_id_t'(next_random());
    for (int unsigned word = 0; word < CTX_KEY_WORDS; word++) begin
      request.key[word*32+:32] = 32'(next_random());
    end
    return request;
  endfunction

  // reference model
  bit              model_init_done;
  int unsigned     model_cleared;
  int unsigned     model_ptr;
  int unsigned     model_epoch;
  int unsigned     model_clear_cycles;
  copy_word_t      model_copy                [TABLE_LOCATIONS];
  visit_t          model_visit_s1;
  visit_t          model_visit_s2;
  maint_t          model_queue               [              $];

  // statistics
  int unsigned     error_count;
  int unsigned     cycle_count;
  int unsigned     enabled_count;
  int unsigned     visit_count;
  int unsigned     valid_visit_count;
  int unsigned     collision_count;
  int unsigned     stash_visit_count;
  int unsigned     epoch_wrap_count;
  int unsigned     clear_pass_count;
  int unsigned     queue_full_count;
  int unsigned     queue_push_count;
  int unsigned     queue_pop_count;
  int unsigned     dropped_request_count;
  int unsigned     reset_count;
  int unsigned     first_cycle_request_count;
  longint unsigned seed_value;
  int unsigned     min_epoch_wraps;

  task automatic report(input string message);
    error_count++;
    if (error_count <= 20) begin
      $display("timebase: cycle %0d: %s", cycle_count, message);
    end
  endtask

  task automatic model_reset();
    model_init_done = 1'b0;
    model_cleared = 0;
    model_ptr = 0;
    model_epoch = 0;
    model_clear_cycles = 0;
    model_visit_s1 = '{valid: 1'b0, location: 0, entry: '0};
    model_visit_s2 = '{valid: 1'b0, location: 0, entry: '0};
    model_queue.delete();
  endtask

  // outputs against the model, then the model takes the clock edge
  task automatic check_and_advance();
    bit stash_due;
    bit push;
    bit pop;

    if (timebase_init_done !== model_init_done) begin
      report($sformatf("init_done %b expected %b", timebase_init_done, model_init_done));
    end
    if (timebase_lookup_clear_valid !== (!model_init_done && pipe_en)) begin
      report($sformatf(
             "clear_valid %b expected %b", timebase_lookup_clear_valid, !model_init_done && pipe_en
             ));
    end
    if (timebase_lookup_clear_valid && (int'(timebase_lookup_clear_bucket) != model_cleared)) begin
      report($sformatf("clear bucket %0d expected %0d", timebase_lookup_clear_bucket, model_cleared
             ));
    end
    if ((int'(timebase_sweep_ptr) != model_ptr) || (int'(timebase_epoch) != model_epoch)) begin
      report($sformatf(
             "pointer %0d epoch %0d expected %0d %0d",
             timebase_sweep_ptr,
             timebase_epoch,
             model_ptr,
             model_epoch
             ));
    end

    stash_due = model_init_done && ((model_ptr % STASH_STRIDE) == 0);
    if (timebase_stash_visit_valid !== stash_due) begin
      report($sformatf(
             "stash visit %b expected %b at pointer %0d",
             timebase_stash_visit_valid,
             stash_due,
             model_ptr
             ));
    end else if (stash_due) begin
      if (int'(timebase_stash_visit_index) != model_ptr / STASH_STRIDE) begin
        report($sformatf(
               "stash index %0d expected %0d", timebase_stash_visit_index, model_ptr / STASH_STRIDE
               ));
      end
      if (pipe_en) begin
        stash_visit_count++;
      end
    end

    if (timebase_lookup_visit_valid !== model_visit_s2.valid) begin
      report($sformatf(
             "visit valid %b expected %b", timebase_lookup_visit_valid, model_visit_s2.valid));
    end else if (model_visit_s2.valid) begin
      if ((int'(timebase_lookup_visit_location) != model_visit_s2.location) ||
          (timebase_lookup_visit_entry !== model_visit_s2.entry)) begin
        report($sformatf(
               "visit %0d entry %h expected %0d %h",
               timebase_lookup_visit_location,
               timebase_lookup_visit_entry,
               model_visit_s2.location,
               model_visit_s2.entry
               ));
      end
      if (pipe_en) begin
        visit_count++;
        if (model_visit_s2.entry[EPOCH_W]) begin
          valid_visit_count++;
        end
      end
    end

    if (timebase_lookup_invalidate_ready !==
        (pipe_en && model_init_done && (model_queue.size() < QUEUE_DEPTH))) begin
      report($sformatf(
             "invalidate ready %b with %0d queued",
             timebase_lookup_invalidate_ready,
             model_queue.size()
             ));
    end
    if (timebase_ingress_maint_valid !== (model_queue.size() != 0)) begin
      report(
          $sformatf(
          "maintenance valid %b with %0d queued", timebase_ingress_maint_valid, model_queue.size()
          ));
    end else if (model_queue.size() != 0 && timebase_ingress_maint !== model_queue[0]) begin
      report("maintenance request differs from the queue head");
    end

    // clock edge
    push = lookup_timebase_invalidate_valid && pipe_en && model_init_done &&
        (model_queue.size() < QUEUE_DEPTH);
    pop = (model_queue.size() != 0) && ingress_timebase_maint_ready && pipe_en;
    if (lookup_timebase_invalidate_valid && pipe_en && model_init_done && !push) begin
      queue_full_count++;
    end

    if (pipe_en) begin
      enabled_count++;
      if (!model_init_done) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          model_copy[way*BUCKETS+model_cleared] = '0;
        end
        model_cleared++;
        model_clear_cycles++;
        if (model_cleared == BUCKETS) begin
          model_init_done = 1'b1;
          clear_pass_count++;
        end
        model_visit_s2 = model_visit_s1;
        model_visit_s1 = '{valid: 1'b0, location: 0, entry: '0};
      end else begin
        model_visit_s2 = model_visit_s1;
        model_visit_s1 = '{valid: 1'b1, location: model_ptr, entry: model_copy[model_ptr]};
        if (lookup_timebase_copy_wr_en && (int'(lookup_timebase_copy_wr_addr) == model_ptr)) begin
          collision_count++;
        end
        if (model_ptr == TABLE_LOCATIONS - 1) begin
          model_ptr   = 0;
          model_epoch = (model_epoch + 1) % (1 << EPOCH_W);
          if (model_epoch == 0) begin
            epoch_wrap_count++;
          end
        end else begin
          model_ptr++;
        end
      end
    end

    if (lookup_timebase_copy_wr_en) begin
      model_copy[lookup_timebase_copy_wr_addr] = lookup_timebase_copy_wr_data;
    end

    if (pop) begin
      void'(model_queue.pop_front());
      queue_pop_count++;
    end
    if (push) begin
      model_queue.push_back(lookup_timebase_invalidate);
      queue_push_count++;
    end
  endtask

  // a random start value of the clock may give an edge at time zero
  initial begin
    #1;
    forever begin
      @(negedge clk);
      cycle_count++;
      if (!rst_n) begin
        model_reset();
        if (timebase_init_done !== 1'b0 || timebase_ingress_maint_valid !== 1'b0 ||
          timebase_lookup_visit_valid !== 1'b0) begin
          report("outputs not in their reset state during reset");
        end
      end else begin
        check_and_advance();
      end
    end
  end

  // stimulus, driven just after each rising edge
  int unsigned pipe_en_percent;
  int unsigned write_percent;
  int unsigned request_percent;
  int unsigned ready_percent;
  bit          first_cycle_after_reset;

  task automatic drive_cycle();
    pipe_en = chance(pipe_en_percent);

    lookup_timebase_copy_wr_en = 1'b0;
    if (model_init_done && chance(write_percent)) begin
      case (random_below(
          4
      ))
        0: lookup_timebase_copy_wr_addr = LOCATION_W'(model_ptr);
        1: lookup_timebase_copy_wr_addr = LOCATION_W'((model_ptr + 1) % TABLE_LOCATIONS);
        2: lookup_timebase_copy_wr_addr = LOCATION_W'((model_ptr + 2) % TABLE_LOCATIONS);
        default: lookup_timebase_copy_wr_addr = LOCATION_W'(random_below(TABLE_LOCATIONS));
      endcase
      lookup_timebase_copy_wr_en   = 1'b1;
      lookup_timebase_copy_wr_data = copy_word_t'(next_random());
    end else begin
      lookup_timebase_copy_wr_addr = LOCATION_W'(next_random());
      lookup_timebase_copy_wr_data = copy_word_t'(next_random());
    end

    // a request without ready is held or withdrawn at random, and reset withdraws it
    if (lookup_timebase_invalidate_valid && !timebase_lookup_invalidate_ready_seen &&
        !first_cycle_after_reset && chance(
            50
        )) begin
      lookup_timebase_invalidate_valid = 1'b1;
    end else begin
      if (lookup_timebase_invalidate_valid && !timebase_lookup_invalidate_ready_seen &&
          !first_cycle_after_reset) begin
        dropped_request_count++;
      end
      lookup_timebase_invalidate_valid = chance(request_percent) || first_cycle_after_reset;
      lookup_timebase_invalidate = random_invalidate();
      if (first_cycle_after_reset) begin
        first_cycle_request_count++;
      end
    end

    ingress_timebase_maint_ready = pipe_en && chance(ready_percent);
    first_cycle_after_reset = 1'b0;
  endtask

  // handshake sampled before the edge for the driver
  logic timebase_lookup_invalidate_ready_seen;

  initial
    forever begin
      @(negedge clk);
      timebase_lookup_invalidate_ready_seen = timebase_lookup_invalidate_ready;
    end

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
    min_epoch_wraps = MIN_EPOCH_WRAPS;
    cycle_count = 0;
    enabled_count = 0;
    visit_count = 0;
    valid_visit_count = 0;
    collision_count = 0;
    stash_visit_count = 0;
    epoch_wrap_count = 0;
    clear_pass_count = 0;
    queue_full_count = 0;
    queue_push_count = 0;
    queue_pop_count = 0;
    dropped_request_count = 0;
    reset_count = 0;
    first_cycle_request_count = 0;
    first_cycle_after_reset = 1'b0;
    model_reset();

    for (int unsigned index = 0; index < RESETS; index++) begin
      reset_at[index] = (index + 1) * RESET_SPAN / (RESETS + 2) + random_below(RESET_SPAN / 20);
    end

    // a falling edge at time zero resets every flop whatever its random start
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    pipe_en = 1'b0;
    lookup_timebase_copy_wr_en = 1'b0;
    lookup_timebase_copy_wr_addr = '0;
    lookup_timebase_copy_wr_data = '0;
    lookup_timebase_invalidate_valid = 1'b0;
    lookup_timebase_invalidate = '0;
    ingress_timebase_maint_ready = 1'b0;
    pipe_en_percent = 90;
    write_percent = 30;
    request_percent = 20;
    ready_percent = 50;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    first_cycle_after_reset = 1'b1;
    drive_cycle();

    for (int unsigned cycle = 1; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;

      // traffic phases
      if (cycle % 2000 == 0) begin
        pipe_en_percent = chance(30) ? 40 + random_below(50) : 100 - random_below(5);
        write_percent   = random_below(60);
        request_percent = random_below(70);
        ready_percent   = chance(20) ? random_below(10) : 20 + random_below(80);
      end

      // reset in mid-traffic, asserted away from the clock edge
      for (int unsigned index = 0; index < RESETS; index++) begin
        if (cycle == reset_at[index]) begin
          #2;
          rst_n = 1'b0;
          reset_count++;
          repeat (1 + random_below(3)) @(posedge clk);
          #1;
          rst_n = 1'b1;
          first_cycle_after_reset = 1'b1;
        end
      end

      drive_cycle();
    end

    @(posedge clk);
    #1;
    if (error_count == 0 && clear_pass_count == RESETS + 1 && reset_count == RESETS &&
        stash_visit_count > 0 && valid_visit_count > 0 && collision_count > 0 &&
        queue_full_count > 0 && queue_pop_count > 0 && epoch_wrap_count >= min_epoch_wraps &&
        first_cycle_request_count == RESETS + 1) begin
      $display(
          "PASS timebase build=%s seed=%0d cycles=%0d enabled=%0d visits=%0d valid_visits=%0d collisions=%0d stash_visits=%0d clear_passes=%0d epoch=%0d epoch_wraps=%0d pushes=%0d pops=%0d full=%0d resets=%0d",
          BUILD, seed_value, cycle_count, enabled_count, visit_count, valid_visit_count,
          collision_count, stash_visit_count, clear_pass_count, model_epoch, epoch_wrap_count,
          queue_push_count, queue_pop_count, queue_full_count, reset_count);
      $finish;
    end else begin
      $display(
          "FAIL timebase build=%s seed=%0d errors=%0d clear_passes=%0d stash_visits=%0d valid_visits=%0d collisions=%0d full=%0d pops=%0d epoch_wraps=%0d first_cycle_requests=%0d",
          BUILD, seed_value, error_count, clear_pass_count, stash_visit_count, valid_visit_count,
          collision_count, queue_full_count, queue_pop_count, epoch_wrap_count,
          first_cycle_request_count);
      $fatal(1, "timebase failed");
    end
  end

endmodule
