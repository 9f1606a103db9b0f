module pmap_lookup_sweep
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pipe_en,
    input  epoch_t                             timebase_epoch,
    input  logic                               timebase_lookup_visit_valid,
    input  logic          [    LOCATION_W-1:0] timebase_lookup_visit_location,
    input  logic          [         EPOCH_W:0] timebase_lookup_visit_entry,
    input  logic                               stash_sweep_visit_valid,
    input  logic          [       STASH_W-1:0] stash_sweep_visit_index,
    input  epoch_t                             stash_sweep_visit_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_word_t                       stash_sweep_visit_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lookup_write_t [INFLIGHT_DEPTH-1:0] inflight_write,
    input  lookup_op_e                         front_sweep_op_s19,
    input  ctx_id_t                            front_sweep_ctx_id_s19,
    input  logic                               timebase_lookup_invalidate_ready,
    output logic                               lookup_timebase_invalidate_valid,
    output maint_t                             lookup_timebase_invalidate
);

  localparam int unsigned STASH_FLAG_BIT = CTX_ID_W - 1;

  // The visit read the sweep copy in the pointer cycle. Writes decided in that
  // cycle and the one before it are still on their way to the copy; writes
  // decided after the pointer cycle belong after the visit and are left out.
  localparam int unsigned POINTER_CYCLE_WRITE = 1;
  localparam int unsigned EARLIER_WRITE = 2;

  // invalidates in the time base queue or the pipeline, at most the queue
  // depth plus the one maintenance slot between the queue and S19
  localparam int unsigned SENT_DEPTH = 8;

  typedef struct packed {
    logic   valid;
    epoch_t expiry;
  } copy_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_location(input lookup_write_t write,
                                           input logic [LOCATION_W-1:0] location);
    return write.valid && !write.location.stash &&
        ({write.location.way, write.location.bucket} == location);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic expired(input copy_entry_t entry, input epoch_t epoch);
    epoch_t distance;
    distance = epoch - entry.expiry;
    return entry.valid && !distance[EPOCH_W-1];
  endfunction

  function automatic maint_t invalidate_of(input ctx_id_t ctx_id, input epoch_t expiry);
    maint_t       operation;
    lookup_word_t seen;
    seen             = '0;
    seen.valid       = 1'b1;
    seen.expiry      = expiry;
    operation.op     = MAINT_INVALIDATE;
    operation.ctx_id = ctx_id;
    operation.key    = word_to_sw(seen);
    return operation;
  endfunction

  // epoch of the pointer cycle
  epoch_t visit_epoch_s1;
  epoch_t visit_epoch_s2;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      visit_epoch_s1 <= timebase_epoch;
      visit_epoch_s2 <= visit_epoch_s1;
    end
  end

  // table visit
  copy_entry_t table_entry;
  logic        table_expired;
  maint_t      table_invalidate;

  always_comb begin
    table_entry = copy_entry_t'(timebase_lookup_visit_entry);
    if (writes_location(inflight_write[EARLIER_WRITE], timebase_lookup_visit_location)) begin
      table_entry.valid  = inflight_write[EARLIER_WRITE].word.valid;
      table_entry.expiry = inflight_write[EARLIER_WRITE].word.expiry;
    end
    if (writes_location(inflight_write[POINTER_CYCLE_WRITE], timebase_lookup_visit_location)) begin
      table_entry.valid  = inflight_write[POINTER_CYCLE_WRITE].word.valid;
      table_entry.expiry = inflight_write[POINTER_CYCLE_WRITE].word.expiry;
    end
  end

  assign table_expired = timebase_lookup_visit_valid && expired(table_entry, visit_epoch_s2);
  assign table_invalidate = invalidate_of(
      ctx_id_t'(timebase_lookup_visit_location), table_entry.expiry
  );

  // invalidates sent and not yet decided
  // A timed-out entry is found again on every pass until its invalidate
  // executes. Each invalidate is sent once and held here until its decision
  // at S19, because copies sent on later passes would fill the queue and hold
  // back the invalidates of other entries past the half range of the epoch.
  logic    [SENT_DEPTH-1:0] sent_valid;
  ctx_id_t                  sent_ctx_id     [SENT_DEPTH];
  logic                     sent_room;
  logic                     sent_push;
  logic    [SENT_DEPTH-1:0] sent_free_first;
  logic    [SENT_DEPTH-1:0] sent_done_first;

  function automatic logic is_sent(input ctx_id_t ctx_id);
    logic found;
    found = 1'b0;
    for (int unsigned entry = 0; entry < SENT_DEPTH; entry++) begin
      found |= sent_valid[entry] && (sent_ctx_id[entry] == ctx_id);
    end
    return found;
  endfunction

  // stash visit, held while table requests take the port
  copy_entry_t stash_entry;
  logic        stash_expired;
  ctx_id_t     stash_ctx_id;
  logic        table_request;
  logic        pending_valid;
  maint_t      pending_invalidate;
  logic        pending_sent;

  assign stash_entry.valid  = stash_sweep_visit_word.valid;
  assign stash_entry.expiry = stash_sweep_visit_word.expiry;

  always_comb begin
    stash_ctx_id                 = '0;
    stash_ctx_id[STASH_FLAG_BIT] = 1'b1;
    stash_ctx_id[STASH_W-1:0]    = stash_sweep_visit_index;
  end

  assign stash_expired = stash_sweep_visit_valid && expired(
      stash_entry, stash_sweep_visit_epoch
  ) && !is_sent(
      stash_ctx_id
  );
  assign table_request = table_expired && !is_sent(ctx_id_t'(timebase_lookup_visit_location));

  // The table request is registered, so that no visit input reaches the time
  // base port, and is offered in the next enabled cycle only. A request that
  // is not taken then is dropped, and the visit of the next pass finds the
  // entry again.
  logic   request_valid;
  maint_t request_invalidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (pipe_en) begin
      request_valid <= table_request;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en && table_request) begin
      request_invalidate <= table_invalidate;
    end
  end

  // offer, table request ahead of the stash
  assign sent_room = !(&sent_valid);

  assign lookup_timebase_invalidate_valid = sent_room && (request_valid || pending_valid);
  assign lookup_timebase_invalidate = request_valid ? request_invalidate : pending_invalidate;
  assign pending_sent = sent_room && !request_valid && pending_valid &&
      timebase_lookup_invalidate_ready;
  assign sent_push = lookup_timebase_invalidate_valid && timebase_lookup_invalidate_ready;

  always_comb begin
    sent_free_first = '0;
    sent_done_first = '0;
    for (int entry = SENT_DEPTH - 1; entry >= 0; entry--) begin
      if (!sent_valid[entry]) begin
        sent_free_first = '0;
        sent_free_first[entry] = 1'b1;
      end
    end
    for (int entry = SENT_DEPTH - 1; entry >= 0; entry--) begin
      if (sent_valid[entry] && (sent_ctx_id[entry] == front_sweep_ctx_id_s19)) begin
        sent_done_first = '0;
        sent_done_first[entry] = 1'b1;
      end
    end
    if (!pipe_en || (front_sweep_op_s19 != OP_INVALIDATE)) begin
      sent_done_first = '0;
    end
    if (!sent_push) begin
      sent_free_first = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= '0;
    end else if (pipe_en) begin
      sent_valid <= (sent_valid & ~sent_done_first) | sent_free_first;
    end
  end

  // the record takes its id from the two registered requests, beside the offer select
  ctx_id_t sent_push_ctx_id;

  assign sent_push_ctx_id = request_valid ? request_invalidate.ctx_id : pending_invalidate.ctx_id;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < SENT_DEPTH; entry++) begin
      if (pipe_en && sent_free_first[entry]) begin
        sent_ctx_id[entry] <= sent_push_ctx_id;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (pipe_en) begin
      if (stash_expired) begin
        pending_valid <= 1'b1;
      end else if (pending_sent) begin
        pending_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en && stash_expired) begin
      pending_invalidate <= invalidate_of(stash_ctx_id, stash_entry.expiry);
    end
  end

endmodule
