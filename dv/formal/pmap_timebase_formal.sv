module pmap_timebase_formal
  import pmap_pkg::*;
#(
    localparam int unsigned PROBE_BITS = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pipe_en,
    input logic                  invalidate_valid,
    input logic [PROBE_BITS-1:0] invalidate_probe,
    input logic                  maint_ready
);

  localparam int unsigned MODEL_DEPTH = INVALIDATE_DEPTH + 2;
  localparam int unsigned COUNT_W = $clog2(MODEL_DEPTH + 1);
  localparam int unsigned CLEAR_W = BUCKET_W + 1;
  localparam logic [LOCATION_W-1:0] LAST_LOCATION = LOCATION_W'(TABLE_LOCATIONS - 1);

  typedef logic [PROBE_BITS-1:0] probe_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CLEAR_W-1:0] clear_count_t;

  // Only the probe bits of an invalidate carry symbolic values, and only they
  // are compared, so the rest of the queue words drop out of the proof.
  function automatic maint_t probe_maint(input probe_t probe);
    maint_t maint;
    maint = '0;
    maint.op = MAINT_INVALIDATE;
    maint.ctx_id[3:0] = probe[3:0];
    maint.key[0] = probe[4];
    maint.key[$bits(maint.key)-1] = probe[5];
    return maint;
  endfunction

  function automatic probe_t maint_probe(input maint_t maint);
    return {maint.key[$bits(maint.key)-1], maint.key[0], maint.ctx_id[3:0]};
  endfunction

  epoch_t                  timebase_epoch;
  logic   [LOCATION_W-1:0] timebase_sweep_ptr;
  logic                    timebase_stash_visit_valid;
  logic   [   STASH_W-1:0] timebase_stash_visit_index;
  logic                    timebase_lookup_visit_valid;
  logic   [LOCATION_W-1:0] timebase_lookup_visit_location;
  logic   [     EPOCH_W:0] timebase_lookup_visit_entry;
  logic                    timebase_lookup_invalidate_ready;
  logic                    timebase_ingress_maint_valid;
  maint_t                  timebase_ingress_maint;
  logic                    timebase_lookup_clear_valid;
  logic   [  BUCKET_W-1:0] timebase_lookup_clear_bucket;
  logic                    timebase_init_done;

  pmap_timebase u_dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .timebase_epoch                  (timebase_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .lookup_timebase_copy_wr_en      (1'b0),
      .lookup_timebase_copy_wr_addr    ('0),
      .lookup_timebase_copy_wr_data    ('0),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .lookup_timebase_invalidate_valid(invalidate_valid),
      .lookup_timebase_invalidate      (probe_maint(invalidate_probe)),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
      .timebase_ingress_maint          (timebase_ingress_maint),
      .ingress_timebase_maint_ready    (maint_ready),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .timebase_init_done              (timebase_init_done)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the ingress takes a maintenance operation only in an enabled cycle
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (maint_ready) begin
      assume (pipe_en);
    end
  end

  // reference clear pass, sweep and stash visits
  clear_count_t                                   clear_count_q;
  logic                                           init_done;
  logic         [ LOCATION_W-1:0]                 position_q;
  epoch_t                                         epoch_q;
  logic         [STASH_DEPTH-1:0]                 stash_visited_q;
  logic         [            1:0]                 visit_valid_q;
  logic         [            1:0][LOCATION_W-1:0] visit_location_q;
  logic                                           stash_due;
  logic         [    STASH_W-1:0]                 stash_due_index;

  assign init_done = (clear_count_q == clear_count_t'(BUCKETS));
  assign stash_due = init_done && ((32'(position_q) % STASH_STRIDE) == 0);
  assign stash_due_index = STASH_W'(32'(position_q) / STASH_STRIDE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_count_q    <= '0;
      position_q       <= '0;
      epoch_q          <= '0;
      stash_visited_q  <= '0;
      visit_valid_q    <= '0;
      visit_location_q <= '0;
    end else if (pipe_en) begin
      visit_valid_q    <= {visit_valid_q[0], init_done};
      visit_location_q <= {visit_location_q[0], position_q};
      if (!init_done) begin
        clear_count_q <= clear_count_q + 1'b1;
      end else begin
        position_q <= (position_q == LAST_LOCATION) ? '0 : position_q + 1'b1;
        if (position_q == LAST_LOCATION) begin
          epoch_q <= epoch_q + 1'b1;
          stash_visited_q <= '0;
        end else if (stash_due) begin
          stash_visited_q[stash_due_index] <= 1'b1;
        end
      end
    end
  end

  // reference invalidate queue
  count_t                   queue_count_q;
  probe_t [MODEL_DEPTH-1:0] queue_entry_q;
  probe_t [MODEL_DEPTH-1:0] queue_view;
  logic                     queue_push;
  logic                     queue_pop;

  assign queue_push = invalidate_valid && timebase_lookup_invalidate_ready;
  assign queue_pop  = timebase_ingress_maint_valid && maint_ready;

  always_comb begin
    for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
      if (count_t'(index) < queue_count_q) begin
        queue_view[index] = queue_entry_q[index];
      end else if ((count_t'(index) == queue_count_q) && queue_push) begin
        queue_view[index] = invalidate_probe;
      end else begin
        queue_view[index] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_entry_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + count_t'(queue_push) - count_t'(queue_pop);
      if (queue_pop) begin
        for (int unsigned index = 0; index + 1 < MODEL_DEPTH; index++) begin
          queue_entry_q[index] <= queue_view[index+1];
        end
        queue_entry_q[MODEL_DEPTH-1] <= '0;
      end else begin
        queue_entry_q <= queue_view;
      end
    end
  end

  // checks
  always_comb begin
    if (rst_n) begin
      // clear pass, then the sweep
      assert (clear_count_q <= clear_count_t'(BUCKETS));
      assert (u_dut.clear_bucket_q == BUCKET_W'(clear_count_q));
      assert (timebase_init_done == init_done);
      assert (timebase_lookup_clear_valid == (pipe_en && !init_done));
      if (!init_done) begin
        assert (timebase_lookup_clear_bucket == BUCKET_W'(clear_count_q));
      end
      assert (timebase_sweep_ptr == position_q);
      assert (u_dut.sweep_count_q == position_q);
      for (int unsigned way = 0; way < WAYS; way++) begin
        assert (u_dut.sweep_address_q[way] == position_q);
        assert (u_dut.write_clear_done_q[way] == init_done);
        assert (u_dut.write_clear_bucket_q[way] == BUCKET_W'(clear_count_q));
      end
      assert (timebase_epoch == epoch_q);
      if (!init_done) begin
        assert ((position_q == '0) && (epoch_q == '0));
      end

      // stash entry i at position i x STASH_STRIDE, once per pass
      assert (timebase_stash_visit_valid == stash_due);
      if (stash_due) begin
        assert (timebase_stash_visit_index == stash_due_index);
        if (pipe_en) begin
          assert (!stash_visited_q[stash_due_index]);
        end
      end
      if (pipe_en && init_done && (position_q == LAST_LOCATION)) begin
        assert (stash_visited_q == '1);
      end
      for (int unsigned stash = 0; stash < STASH_DEPTH; stash++) begin
        assert (stash_visited_q[stash] == (init_done && (32'(position_q) > stash * STASH_STRIDE)));
      end

      // sweep copy visits two enabled cycles behind the pointer
      assert (timebase_lookup_visit_valid == visit_valid_q[1]);
      if (visit_valid_q[1]) begin
        assert (timebase_lookup_visit_location == visit_location_q[1]);
      end
      assert (u_dut.visit_valid_s1 == visit_valid_q[0]);
      if (visit_valid_q[0]) begin
        assert (u_dut.visit_location_s1 == visit_location_q[0]);
      end

      // invalidate queue order
      assert (queue_count_q <= count_t'(INVALIDATE_DEPTH));
      assert (u_dut.invalidate_count_q == queue_count_q);
      assert (u_dut.invalidate_tail_q == u_dut.invalidate_head_q + 2'(queue_count_q));
      assert (timebase_ingress_maint_valid == (queue_count_q != '0));
      if (timebase_ingress_maint_valid) begin
        assert (timebase_ingress_maint.op == MAINT_INVALIDATE);
        assert (maint_probe(timebase_ingress_maint) == queue_entry_q[0]);
      end
      if (queue_push) begin
        assert (pipe_en && init_done);
      end
    end
  end

  // queue correspondence, which closes the induction
  for (genvar index = 0; index < INVALIDATE_DEPTH; index++) begin : g_queue_link
    logic [1:0] slot;

    assign slot = u_dut.invalidate_head_q + 2'(index);

    always_comb begin
      if (rst_n && (count_t'(index) < queue_count_q)) begin
        assert (u_dut.invalidate_queue[slot].op == MAINT_INVALIDATE);
        assert (maint_probe(u_dut.invalidate_queue[slot]) == queue_entry_q[index]);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (pipe_en && init_done && (position_q == LAST_LOCATION) && (epoch_q == epoch_t'(1)));
      cover ((queue_count_q == count_t'(INVALIDATE_DEPTH)) && invalidate_valid && queue_pop);
    end
  end

endmodule
