module pmap_timebase_checker
  import pmap_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH        = 4,
    parameter int unsigned INVALIDATE_COUNT_W = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pipe_en,
    input epoch_t                             timebase_epoch,
    input logic      [        LOCATION_W-1:0] timebase_sweep_ptr,
    input logic                               timebase_stash_visit_valid,
    input logic      [           STASH_W-1:0] timebase_stash_visit_index,
    input logic                               lookup_timebase_copy_wr_en,
    input logic                               timebase_lookup_visit_valid,
    input logic                               lookup_timebase_invalidate_valid,
    input maint_op_e                          lookup_timebase_invalidate_op,
    input logic                               timebase_lookup_invalidate_ready,
    input logic                               timebase_ingress_maint_valid,
    input maint_t                             timebase_ingress_maint,
    input logic                               ingress_timebase_maint_ready,
    input logic                               timebase_lookup_clear_valid,
    input logic      [          BUCKET_W-1:0] timebase_lookup_clear_bucket,
    input logic                               timebase_init_done,
    input logic      [INVALIDATE_COUNT_W-1:0] invalidate_count_q,
    input logic                               invalidate_push,
    input logic                               invalidate_pop
);

  localparam logic [LOCATION_W-1:0] LAST_LOCATION = LOCATION_W'(TABLE_LOCATIONS - 1);
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);
  localparam logic [LOCATION_W-1:0] STRIDE_MASK = LOCATION_W'(STASH_STRIDE - 1);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // control signals known
  outputs_known :
  assert property (!$isunknown(
      {
        timebase_init_done,
        timebase_lookup_clear_valid,
        timebase_lookup_invalidate_ready,
        timebase_ingress_maint_valid,
        timebase_stash_visit_valid,
        timebase_lookup_visit_valid
      }
  ))
  else $error("pmap_timebase: control output unknown");

  // clear pass
  clear_only_before_init :
  assert property (timebase_lookup_clear_valid |-> !timebase_init_done && pipe_en)
  else $error("pmap_timebase: clear strobe after init_done or in a frozen cycle");

  clear_every_enabled_cycle :
  assert property (!timebase_init_done && pipe_en |-> timebase_lookup_clear_valid)
  else $error("pmap_timebase: clear pass skipped an enabled cycle");

  clear_bucket_steps :
  assert property (timebase_lookup_clear_valid && (timebase_lookup_clear_bucket != LAST_BUCKET)
                   |=> timebase_lookup_clear_bucket == $past(
      timebase_lookup_clear_bucket
  ) + 1'b1)
  else $error("pmap_timebase: clear bucket did not step by one");

  init_done_at_last_bucket :
  assert property ($rose(
      timebase_init_done
  ) |-> $past(
      timebase_lookup_clear_valid
  ) && ($past(
      timebase_lookup_clear_bucket
  ) == LAST_BUCKET))
  else $error("pmap_timebase: init_done rose before the last bucket was cleared");

  init_done_stays :
  assert property (timebase_init_done |=> timebase_init_done)
  else $error("pmap_timebase: init_done fell outside reset");

  no_lookup_write_in_clear :
  assert property (!timebase_init_done |-> !lookup_timebase_copy_wr_en)
  else $error("pmap_timebase: sweep copy written by the lookup during the clear pass");

  // sweep pointer and epoch
  pointer_holds_in_clear :
  assert property (!timebase_init_done |-> timebase_sweep_ptr == '0 && timebase_epoch == '0)
  else $error("pmap_timebase: sweep moved before init_done");

  pointer_steps :
  assert property (timebase_init_done && pipe_en && (timebase_sweep_ptr != LAST_LOCATION)
                   |=> timebase_sweep_ptr == $past(
      timebase_sweep_ptr
  ) + 1'b1 && $stable(
      timebase_epoch
  ))
  else $error("pmap_timebase: sweep pointer did not step by one");

  pointer_wraps :
  assert property (timebase_init_done && pipe_en && (timebase_sweep_ptr == LAST_LOCATION)
                   |=> timebase_sweep_ptr == '0 && timebase_epoch == $past(
      timebase_epoch
  ) + 1'b1)
  else $error("pmap_timebase: epoch did not advance at the pointer wrap");

  frozen_sweep :
  assert property (!pipe_en |=> $stable(timebase_sweep_ptr) && $stable(timebase_epoch))
  else $error("pmap_timebase: sweep moved in a frozen cycle");

  // stash visit
  stash_visit_position :
  assert property (timebase_stash_visit_valid
                   |-> timebase_init_done
                   && (33'(timebase_sweep_ptr) == 33'(timebase_stash_visit_index) * 33'(STASH_STRIDE)))
  else
    $error(
        "pmap_timebase: stash visit at pointer %0d index %0d",
        timebase_sweep_ptr,
        timebase_stash_visit_index
    );

  stash_visit_due :
  assert property (timebase_init_done && ((timebase_sweep_ptr & STRIDE_MASK) == '0)
                   |-> timebase_stash_visit_valid)
  else $error("pmap_timebase: stash visit missed at pointer %0d", timebase_sweep_ptr);

  // invalidate queue
  queue_bounds :
  assert property (33'(invalidate_count_q) <= 33'(QUEUE_DEPTH))
  else $error("pmap_timebase: invalidate queue holds %0d entries", invalidate_count_q);

  queue_ready_rule :
  assert property (timebase_lookup_invalidate_ready
                   == (pipe_en && timebase_init_done
                       && (33'(invalidate_count_q) < 33'(QUEUE_DEPTH))))
  else $error("pmap_timebase: invalidate ready does not follow the queue level");

  queue_no_overflow :
  assert property (invalidate_push |-> (33'(invalidate_count_q) < 33'(QUEUE_DEPTH))
                   || invalidate_pop)
  else $error("pmap_timebase: invalidate queue overflow");

  queue_no_underflow :
  assert property (invalidate_pop |-> invalidate_count_q != '0)
  else $error("pmap_timebase: invalidate queue underflow");

  queue_valid_rule :
  assert property (timebase_ingress_maint_valid == (invalidate_count_q != '0))
  else $error("pmap_timebase: maintenance valid does not follow the queue level");

  invalidate_op_only :
  assert property (invalidate_push |-> lookup_timebase_invalidate_op == MAINT_INVALIDATE)
  else
    $error(
        "pmap_timebase: queued operation %0d is not an invalidate", lookup_timebase_invalidate_op
    );

  // handshake towards the ingress
  maint_held :
  assert property (timebase_ingress_maint_valid && !ingress_timebase_maint_ready
                   |=> timebase_ingress_maint_valid && $stable(
      timebase_ingress_maint
  ))
  else $error("pmap_timebase: maintenance request dropped or changed before ready");

  // A simulation starts from random flop values, and a reset already low at time
  // zero gives the flops no edge, so the reset checks start at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // nothing accepted in reset
  /* verilator lint_off SYNCASYNCNET */
  ready_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |-> !timebase_lookup_invalidate_ready)
  else $error("pmap_timebase: invalidate ready high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // visit follows init_done
  visit_after_init :
  assert property (timebase_lookup_visit_valid |-> timebase_init_done)
  else $error("pmap_timebase: visit before init_done");

  queue_full_cover :
  cover property (lookup_timebase_invalidate_valid && !timebase_lookup_invalidate_ready && pipe_en);

  epoch_wrap_cover :
  cover property (timebase_init_done && pipe_en && (timebase_sweep_ptr == LAST_LOCATION));

endmodule

bind pmap_timebase pmap_timebase_checker #(
    .QUEUE_DEPTH       (INVALIDATE_DEPTH),
    .INVALIDATE_COUNT_W(INVALIDATE_COUNT_W)
) u_pmap_timebase_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .pipe_en                         (pipe_en),
    .timebase_epoch                  (timebase_epoch),
    .timebase_sweep_ptr              (timebase_sweep_ptr),
    .timebase_stash_visit_valid      (timebase_stash_visit_valid),
    .timebase_stash_visit_index      (timebase_stash_visit_index),
    .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
    .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
    .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
    .lookup_timebase_invalidate_op   (lookup_timebase_invalidate.op),
    .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
    .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
    .timebase_ingress_maint          (timebase_ingress_maint),
    .ingress_timebase_maint_ready    (ingress_timebase_maint_ready),
    .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
    .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
    .timebase_init_done              (timebase_init_done),
    .invalidate_count_q              (invalidate_count_q),
    .invalidate_push                 (invalidate_push),
    .invalidate_pop                  (invalidate_pop)
);
