module pmap_timebase_formal_checker
  import pmap_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pipe_en,
    input epoch_t                  timebase_epoch,
    input logic   [LOCATION_W-1:0] timebase_sweep_ptr,
    input logic                    timebase_stash_visit_valid,
    input logic   [   STASH_W-1:0] timebase_stash_visit_index,
    input logic                    timebase_lookup_visit_valid,
    input logic   [LOCATION_W-1:0] timebase_lookup_visit_location,
    input logic                    lookup_timebase_invalidate_valid,
    input maint_t                  lookup_timebase_invalidate,
    input logic                    timebase_lookup_invalidate_ready,
    input logic                    timebase_ingress_maint_valid,
    input maint_t                  timebase_ingress_maint,
    input logic                    ingress_timebase_maint_ready,
    input logic                    timebase_lookup_clear_valid,
    input logic   [  BUCKET_W-1:0] timebase_lookup_clear_bucket,
    input logic                    timebase_init_done,
    input logic   [LOCATION_W-1:0] sweep_count_q,
    input logic   [LOCATION_W-1:0] sweep_address_q                 [WAYS],
    input logic                    write_clear_done_q              [WAYS],
    input logic   [  BUCKET_W-1:0] write_clear_bucket_q            [WAYS]
);

  localparam int unsigned MODEL_DEPTH = QUEUE_DEPTH + 2;
  localparam int unsigned COUNT_W = $clog2(MODEL_DEPTH + 1);
  localparam int unsigned CLEAR_W = BUCKET_W + 1;
  localparam logic [LOCATION_W-1:0] LAST_LOCATION = LOCATION_W'(TABLE_LOCATIONS - 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CLEAR_W-1:0] clear_count_t;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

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
  logic                                           pass_end;

  assign init_done = (32'(clear_count_q) == BUCKETS);
  assign stash_due = init_done && ((32'(position_q) % STASH_STRIDE) == 0);
  assign stash_due_index = STASH_W'(32'(position_q) / STASH_STRIDE);
  assign pass_end = pipe_en && init_done && (position_q == LAST_LOCATION);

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
  maint_t [MODEL_DEPTH-1:0] queue_entry_q;
  maint_t [MODEL_DEPTH-1:0] queue_view;
  logic                     queue_push;
  logic                     queue_pop;

  assign queue_push = lookup_timebase_invalidate_valid && timebase_lookup_invalidate_ready;
  assign queue_pop  = timebase_ingress_maint_valid && ingress_timebase_maint_ready;

  always_comb begin
    for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
      if (count_t'(index) < queue_count_q) begin
        queue_view[index] = queue_entry_q[index];
      end else if ((count_t'(index) == queue_count_q) && queue_push) begin
        queue_view[index] = lookup_timebase_invalidate;
      end else begin
        queue_view[index] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + count_t'(queue_push) - count_t'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
      if (!queue_pop) begin
        queue_entry_q[index] <= queue_view[index];
      end else if (index + 1 < MODEL_DEPTH) begin
        queue_entry_q[index] <= queue_view[index+1];
      end else begin
        queue_entry_q[index] <= '0;
      end
    end
  end

  // clear pass, then one pointer step per enabled cycle
  clear_then_sweep :
  assert property ((timebase_init_done == init_done) &&
                   (timebase_lookup_clear_valid == (pipe_en && !init_done)))
  else $error("pmap_timebase: clear pass differs from %0d enabled cycles after reset", BUCKETS);

  clear_bucket_order :
  assert property (!init_done |-> timebase_lookup_clear_bucket == BUCKET_W'(clear_count_q))
  else
    $error(
        "pmap_timebase: clear bucket %0d, expected %0d", timebase_lookup_clear_bucket, clear_count_q
    );

  pointer_per_enabled_cycle :
  assert property (timebase_sweep_ptr == position_q)
  else $error("pmap_timebase: sweep pointer %0d, expected %0d", timebase_sweep_ptr, position_q);

  logic copies_agree;

  always_comb begin
    copies_agree = (sweep_count_q == position_q);
    for (int unsigned way = 0; way < WAYS; way++) begin
      copies_agree &= (sweep_address_q[way] == position_q);
      copies_agree &= (write_clear_done_q[way] == init_done);
      copies_agree &= (write_clear_bucket_q[way] == BUCKET_W'(clear_count_q));
    end
  end

  pointer_copies_agree :
  assert property (copies_agree)
  else $error("pmap_timebase: a copy of the sweep pointer or the clear state differs");

  epoch_at_wrap :
  assert property (timebase_epoch == epoch_q)
  else $error("pmap_timebase: epoch %0d, expected %0d", timebase_epoch, epoch_q);

  // stash entry i at position i x STASH_STRIDE, once per pass
  stash_visit_rule :
  assert property ((timebase_stash_visit_valid == stash_due) &&
                   (!stash_due || (timebase_stash_visit_index == stash_due_index)))
  else $error("pmap_timebase: stash visit at pointer %0d differs", timebase_sweep_ptr);

  stash_visit_once :
  assert property (pipe_en && stash_due |-> !stash_visited_q[stash_due_index])
  else $error("pmap_timebase: stash entry %0d visited twice in a pass", stash_due_index);

  stash_pass_complete :
  assert property (pass_end |-> stash_visited_q == '1)
  else $error("pmap_timebase: pass ended with stash entries unvisited (%b)", stash_visited_q);

  // sweep copy visit two enabled cycles behind the pointer
  copy_visit_delay :
  assert property ((timebase_lookup_visit_valid == visit_valid_q[1]) &&
                   (!visit_valid_q[1] || (timebase_lookup_visit_location == visit_location_q[1])))
  else $error("pmap_timebase: sweep copy visit differs from the pointer two enabled cycles back");

  // invalidate queue order
  queue_within_depth :
  assert property (32'(queue_count_q) <= QUEUE_DEPTH)
  else $error("pmap_timebase: %0d invalidates held, past the queue depth", queue_count_q);

  queue_valid_pending :
  assert property (timebase_ingress_maint_valid == (queue_count_q != '0))
  else $error("pmap_timebase: maintenance valid with %0d invalidates held", queue_count_q);

  queue_in_order :
  assert property (timebase_ingress_maint_valid |-> timebase_ingress_maint == queue_entry_q[0])
  else $error("pmap_timebase: invalidate offered out of order or changed");

  maint_ready_enabled :
  assert property (ingress_timebase_maint_ready |-> pipe_en)
  else $error("pmap_timebase: maintenance slot offered in a frozen cycle");

  queue_push_enabled :
  assert property (queue_push |-> pipe_en && init_done)
  else $error("pmap_timebase: invalidate accepted in a frozen cycle or before init_done");

  pass_cover :
  cover property (pass_end && (epoch_q == epoch_t'(1)));

  queue_full_cover :
  cover property (32'(queue_count_q) == QUEUE_DEPTH && queue_pop);

endmodule

bind pmap_timebase pmap_timebase_formal_checker #(
    .QUEUE_DEPTH(INVALIDATE_DEPTH)
) u_pmap_timebase_formal_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .pipe_en                         (pipe_en),
    .timebase_epoch                  (timebase_epoch),
    .timebase_sweep_ptr              (timebase_sweep_ptr),
    .timebase_stash_visit_valid      (timebase_stash_visit_valid),
    .timebase_stash_visit_index      (timebase_stash_visit_index),
    .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
    .timebase_lookup_visit_location  (timebase_lookup_visit_location),
    .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
    .lookup_timebase_invalidate      (lookup_timebase_invalidate),
    .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
    .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
    .timebase_ingress_maint          (timebase_ingress_maint),
    .ingress_timebase_maint_ready    (ingress_timebase_maint_ready),
    .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
    .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
    .timebase_init_done              (timebase_init_done),
    .sweep_count_q                   (sweep_count_q),
    .sweep_address_q                 (sweep_address_q),
    .write_clear_done_q              (write_clear_done_q),
    .write_clear_bucket_q            (write_clear_bucket_q)
);
