// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_lookup_checker
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    pipe_en,
    input epoch_t                                  timebase_epoch,
    input logic               [    LOCATION_W-1:0] timebase_sweep_ptr,
    input logic                                    timebase_lookup_clear_valid,
    input bucket_t                                 timebase_lookup_clear_bucket,
    input epoch_t                                  time_table_epoch_s18,
    input epoch_t                                  time_stash_epoch_s18,
    input epoch_t                                  time_epoch_s19,
    input logic                                    time_stepped_s19,
    input logic               [          WAYS-1:0] time_way_passed_s19,
    input logic               [   STASH_DEPTH-1:0] time_stash_passed_s19,
    input lookup_item_t                            front_item_s16,
    input lookup_item_t                            front_item_s18,
    input lookup_item_t                            front_item_s19,
    input pkt_ctrl_t                               front_ctrl_s19,
    input pkt_ctrl_t                               decide_ctrl_s19,
    input lookup_write_t      [INFLIGHT_DEPTH-1:0] inflight_write,
    input lookup_write_t                           decide_write_s19,
    input lookup_result_t                          decide_result_s19,
    input logic               [          WAYS-1:0] decide_live_way_s19,
    input logic               [   STASH_DEPTH-1:0] decide_live_stash_s19,
    input logic                                    decide_first_agrees_s19,
    input logic                                    decide_ahead_timed_out_s19,
    input logic               [          WAYS-1:0] table_ram_wr_en,
    input bucket_t                                 table_ram_wr_addr,
    input lookup_word_t                            table_ram_wr_data,
    input lookup_word_t       [          WAYS-1:0] table_overlay_word_s18,
    input logic                                    lookup_timebase_invalidate_valid,
    input maint_t                                  lookup_timebase_invalidate,
    input logic                                    timebase_lookup_invalidate_ready,
    input maint_t                                  front_maint_s19,
    input logic                                    table_read_any,
    input logic                                    table_read_all,
    input lookup_event_t                           decide_event_s19,
    input maint_result_t                           decide_maint_result_s19,
    input global_count_mask_t                      decide_fb_count_s19,
    input global_count_mask_t                      lookup_ctrl_fb_count,
    input logic               [   STASH_DEPTH-1:0] stash_entry_valid,
    input lookup_word_t       [   STASH_DEPTH-1:0] stash_entry_word
);

  localparam int unsigned NEWEST = 0;
  localparam int unsigned RAM_READ_STAGES = 2;
  localparam int unsigned STASH_SHIFT = $clog2(STASH_STRIDE);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  if (INFLIGHT_DEPTH < RAM_READ_STAGES + 1) begin : g_depth_check
    $error(
        "pmap_lookup: the in-flight table is shorter than the read latency plus the write stage"
    );
  end

  function automatic logic key_op(input lookup_op_e op);
    return (op == OP_COMPRESS) || (op == OP_DECOMP_IR) || (op == OP_DECOMP_OTHER) ||
        (op == OP_INSERT) || (op == OP_DELETE);
  endfunction

  logic hit_s19;

  assign hit_s19 = decide_result_s19.hit;

  // one live location per key, and it is the first valid match seen at S18
  unique_location :
  assert property (key_op(
      front_item_s19.op
  ) |-> $onehot0(
      {decide_live_way_s19, decide_live_stash_s19}
  ))
  else
    $error(
        "pmap_lookup: key live in more than one location (ways %b, stash %b)",
        decide_live_way_s19,
        decide_live_stash_s19
    );

  first_match_is_hit :
  assert property (key_op(front_item_s19.op) && hit_s19 |-> decide_first_agrees_s19)
  else $error("pmap_lookup: hit is not the first valid match of its candidates");

  learned_never_hit :
  assert property (decide_result_s19.learned |-> !hit_s19)
  else $error("pmap_lookup: a learning operation also hit");

  // writes come only from decisions of operations that may write
  logic packet_s19;
  logic bypass_s19;
  logic decided_write_q;

  assign packet_s19 = front_ctrl_s19.valid && (front_ctrl_s19.maint_op == MAINT_NONE);
  assign bypass_s19 = packet_s19 && (front_ctrl_s19.drop ||
      ((front_ctrl_s19.mode != MODE_COMPRESS) && (front_ctrl_s19.mode != MODE_DECOMPRESS)));

  pass_through_never_writes :
  assert property (bypass_s19 |-> !decide_write_s19.valid)
  else $error("pmap_lookup: a pass-through or dropped packet wrote the key table");

  decided_drop_never_writes :
  assert property (packet_s19 && decide_ctrl_s19.drop |-> !decide_write_s19.valid)
  else $error("pmap_lookup: a packet dropped at the decision wrote the key table");

  no_write_without_operation :
  assert property (decide_write_s19.valid |->
                   (front_item_s19.op != OP_NONE) && (front_item_s19.op != OP_READOUT))
  else $error("pmap_lookup: write decided for op %s", front_item_s19.op.name());

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_write_q <= 1'b0;
    end else if (pipe_en) begin
      decided_write_q <= decide_write_s19.valid;
    end
  end

  no_write_without_decision :
  assert property ((|table_ram_wr_en) && !timebase_lookup_clear_valid |-> decided_write_q)
  else $error("pmap_lookup: key-table write with no decision behind it");

  clear_alone :
  assert property (timebase_lookup_clear_valid |-> !inflight_write[NEWEST].valid)
  else $error("pmap_lookup: a decided write met the reset clear pass");

  // the registered write copies equal the write formed from the clear pass and
  // the newest in-flight entry in the same cycle
  logic         [WAYS-1:0] direct_wr_en;
  bucket_t                 direct_wr_addr;
  lookup_word_t            direct_wr_data;

  always_comb begin
    direct_wr_addr = inflight_write[NEWEST].location.bucket;
    direct_wr_data = inflight_write[NEWEST].word;
    for (int unsigned way = 0; way < WAYS; way++) begin
      direct_wr_en[way] = pipe_en && inflight_write[NEWEST].valid &&
          !inflight_write[NEWEST].location.stash &&
          (32'(inflight_write[NEWEST].location.way) == way);
    end
    if (timebase_lookup_clear_valid) begin
      direct_wr_addr = timebase_lookup_clear_bucket;
      direct_wr_data = '0;
      direct_wr_en   = {WAYS{pipe_en}};
    end
  end

  write_copies_enable :
  assert property (table_ram_wr_en == direct_wr_en)
  else
    $error("pmap_lookup: key-table write enables %b, expected %b", table_ram_wr_en, direct_wr_en);

  write_copies_word :
  assert property ((|direct_wr_en) |->
                   (table_ram_wr_addr == direct_wr_addr) && (table_ram_wr_data == direct_wr_data))
  else $error("pmap_lookup: key-table write copies differ at bucket %0d", direct_wr_addr);

  // the S19 copies of the epoch and sweep pointer follow the time base from
  // the first enabled cycle after reset
  logic time_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_loaded <= 1'b0;
    end else if (pipe_en) begin
      time_loaded <= 1'b1;
    end
  end

  logic [       WAYS-1:0] direct_way_passed;
  logic [STASH_DEPTH-1:0] direct_stash_passed;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      direct_way_passed[way] =
          (LOCATION_W'({WAY_W'(way), front_item_s19.bucket[way]}) < timebase_sweep_ptr);
    end
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      direct_stash_passed[index] = (LOCATION_W'(index << STASH_SHIFT) < timebase_sweep_ptr);
    end
  end

  time_epoch_copy :
  assert property (time_loaded |-> time_epoch_s19 == timebase_epoch)
  else $error("pmap_lookup: epoch copy %0d, time base %0d", time_epoch_s19, timebase_epoch);

  time_epoch_s18_copies :
  assert property (time_loaded |->
                   (time_table_epoch_s18 == timebase_epoch) &&
                   (time_stash_epoch_s18 == timebase_epoch))
  else
    $error(
        "pmap_lookup: S18 epoch copies %0d and %0d, time base %0d",
        time_table_epoch_s18,
        time_stash_epoch_s18,
        timebase_epoch
    );

  time_epoch_step :
  assert property (time_loaded && pipe_en |=> time_stepped_s19 == (timebase_epoch != $past(
      timebase_epoch
  )))
  else $error("pmap_lookup: epoch step flag differs from the time base");

  time_passed_flags :
  assert property (time_loaded |->
                   (time_way_passed_s19 == direct_way_passed) &&
                   (time_stash_passed_s19 == direct_stash_passed))
  else
    $error(
        "pmap_lookup: passed flags %b and %b, pointer %0d",
        time_way_passed_s19,
        time_stash_passed_s19,
        timebase_sweep_ptr
    );

  // in-flight entries move one step per enabled cycle and are never lost
  for (genvar depth = 1; depth < INFLIGHT_DEPTH; depth++) begin : g_inflight
    inflight_advances :
    assert property (pipe_en |=> inflight_write[depth] == $past(inflight_write[depth-1]))
    else $error("pmap_lookup: in-flight entry %0d did not advance intact", depth);

    inflight_holds :
    assert property (!pipe_en |=> $stable(inflight_write[depth]))
    else $error("pmap_lookup: in-flight entry %0d moved in a frozen cycle", depth);
  end

  // forwarded write: the shortcut timeout equals the rule applied to its expiry
  logic   [LOCATION_W-1:0] ahead_position;
  epoch_t                  ahead_last_visit;
  epoch_t                  ahead_distance;

  always_comb begin
    if (inflight_write[NEWEST].location.stash) begin
      ahead_position = LOCATION_W'(32'(inflight_write[NEWEST].location.index) << STASH_SHIFT);
    end else begin
      ahead_position = {
        inflight_write[NEWEST].location.way, inflight_write[NEWEST].location.bucket
      };
    end
    ahead_last_visit = timebase_epoch - epoch_t'(!(ahead_position < timebase_sweep_ptr));
    ahead_distance   = ahead_last_visit - inflight_write[NEWEST].word.expiry;
  end

  ahead_timeout_rule :
  assert property (inflight_write[NEWEST].valid && (inflight_write[NEWEST].kind != WRITE_CLEAR)
                   |-> decide_ahead_timed_out_s19 == !ahead_distance[EPOCH_W-1])
  else
    $error(
        "pmap_lookup: forwarded timeout differs from the rule (expiry %0d)",
        inflight_write[NEWEST].word.expiry
    );

  // the hash fold equals the hash of the whole match image
  hash_fold :
  assert property (key_op(
      front_item_s16.op
  ) |-> front_item_s16.bucket == key_buckets(
      front_item_s16.probe, front_item_s16.key_class
  ))
  else $error("pmap_lookup: folded bucket differs from the hash of the key");

  // shadow of every key-table write: the S18 view must equal the table with
  // every earlier decision applied
  lookup_word_t shadow      [WAYS][BUCKETS];
  logic         shadow_known[WAYS][BUCKETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
          shadow_known[way][bucket] <= 1'b0;
        end
      end
    end else begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (table_ram_wr_en[way]) begin
          shadow_known[way][table_ram_wr_addr] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (table_ram_wr_en[way]) begin
        shadow[way][table_ram_wr_addr] <= table_ram_wr_data;
      end
    end
  end

  logic [WAYS-1:0] view_ok_s18;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      bucket_t bucket;
      bucket = front_item_s18.bucket[way];
      if (table_ram_wr_en[way] && (table_ram_wr_addr == bucket)) begin
        view_ok_s18[way] = (table_overlay_word_s18[way] == table_ram_wr_data);
      end else if (shadow_known[way][bucket]) begin
        view_ok_s18[way] = (table_overlay_word_s18[way] == shadow[way][bucket]);
      end else begin
        view_ok_s18[way] = 1'b1;
      end
    end
  end

  in_flight_view :
  assert property (pipe_en && (front_item_s18.op != OP_NONE) |-> &view_ok_s18)
  else $error("pmap_lookup: S18 view of ways %b misses a write", ~view_ok_s18);

  // key-table reads only for an item at S16
  table_read_for_item :
  assert property ((table_read_any == table_read_all) &&
                   (table_read_all == (front_item_s16.op != OP_NONE)))
  else
    $error(
        "pmap_lookup: key-table read enables %b of %b with op %s at S16",
        table_read_any,
        table_read_all,
        front_item_s16.op.name()
    );

  // invalidate wait, from the queue to the decision
  // Every invalidate sent is on record until its decision, and the sweep
  // record allows one per context, so the context ID names it.
  localparam int unsigned WAIT_RECORDS = 2 * INVALIDATE_DEPTH;
  localparam int unsigned WAIT_W = $clog2(INVALIDATE_DECISION_LIMIT + 1);

  logic    [WAIT_RECORDS-1:0]             wait_valid_q;
  ctx_id_t [WAIT_RECORDS-1:0]             wait_ctx_id_q;
  logic    [WAIT_RECORDS-1:0][WAIT_W-1:0] wait_age_q;
  logic                                   invalidate_queued;
  logic                                   invalidate_decided;
  logic    [WAIT_RECORDS-1:0]             wait_done;
  logic    [WAIT_RECORDS-1:0]             wait_late;
  logic    [WAIT_RECORDS-1:0]             wait_free_first;
  logic    [WAIT_RECORDS-1:0]             queued_match;

  assign invalidate_queued = pipe_en && lookup_timebase_invalidate_valid &&
      timebase_lookup_invalidate_ready;
  assign invalidate_decided = pipe_en && (front_item_s19.op == OP_INVALIDATE);

  always_comb begin
    wait_free_first = '0;
    for (int record = WAIT_RECORDS - 1; record >= 0; record--) begin
      wait_done[record] = invalidate_decided && wait_valid_q[record] &&
          (wait_ctx_id_q[record] == front_maint_s19.ctx_id);
      queued_match[record] = (wait_ctx_id_q[record] == lookup_timebase_invalidate.ctx_id);
      wait_late[record] = wait_valid_q[record] &&
          (32'(wait_age_q[record]) >= INVALIDATE_DECISION_LIMIT);
      if (!wait_valid_q[record]) begin
        wait_free_first = '0;
        wait_free_first[record] = invalidate_queued;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
    end else if (pipe_en) begin
      for (int unsigned record = 0; record < WAIT_RECORDS; record++) begin
        if (wait_free_first[record]) begin
          wait_valid_q[record]  <= 1'b1;
          wait_ctx_id_q[record] <= lookup_timebase_invalidate.ctx_id;
          wait_age_q[record]    <= '0;
        end else if (wait_done[record]) begin
          wait_valid_q[record] <= 1'b0;
        end else if (wait_valid_q[record] && !wait_late[record]) begin
          wait_age_q[record] <= wait_age_q[record] + 1'b1;
        end
      end
    end
  end

  invalidate_within_limit :
  assert property (pipe_en |-> !(|wait_late))
  else
    $error(
        "pmap_lookup: an invalidate waited past %0d enabled cycles for its decision",
        INVALIDATE_DECISION_LIMIT
    );

  invalidate_on_record :
  assert property (invalidate_decided |-> |wait_done)
  else
    $error(
        "pmap_lookup: invalidate of context %h decided without being queued", front_maint_s19.ctx_id
    );

  invalidate_once :
  assert property (invalidate_queued |-> !(|(wait_valid_q & queued_match)))
  else
    $error(
        "pmap_lookup: a second invalidate of context %h queued before the first decision",
        lookup_timebase_invalidate.ctx_id
    );

  invalidate_record_room :
  assert property (invalidate_queued |-> !(&wait_valid_q))
  else $error("pmap_lookup: more invalidates outstanding than the checker records");

  cover property (invalidate_queued && (|wait_valid_q));

  // feedback elements
  // The checker finds the element's location from its context ID and takes the
  // newest word there from the table view of S18, the stash entries and the
  // write ahead, then applies the sweep rule to it.
  localparam int unsigned ELEMENT_ENTRY_W = CTX_ID_W - 1;

  fb_element_t                              element_s19;
  logic                                     feedback_s19;
  logic                                     element_stash;
  logic               [ELEMENT_ENTRY_W-1:0] element_entry;
  logic                                     element_no_location;
  lookup_word_t       [           WAYS-1:0] view_word_s19;
  lookup_word_t                             element_word;
  logic               [     LOCATION_W-1:0] element_position;
  logic                                     element_ahead;
  epoch_t                                   element_last_visit;
  epoch_t                                   element_distance;
  logic                                     element_live;
  logic                                     element_applies;
  global_count_mask_t                       element_count;
  global_count_mask_t                       fb_count_due_q;

  assign element_s19 = front_maint_s19.key[FB_W-1:0];
  assign feedback_s19 = (front_item_s19.op == OP_READOUT) && front_item_s19.feedback;
  assign element_stash = front_maint_s19.ctx_id[CTX_ID_W-1];
  assign element_entry = front_maint_s19.ctx_id[ELEMENT_ENTRY_W-1:0];
  assign element_no_location = element_s19.cid_high ||
      (element_stash ? (32'(element_entry) >= STASH_DEPTH) :
                       (32'(element_entry) >= TABLE_LOCATIONS));

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      view_word_s19 <= table_overlay_word_s18;
    end
  end

  always_comb begin
    element_word  = '0;
    element_ahead = 1'b0;
    if (element_stash) begin
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        if (32'(element_entry) == index) begin
          element_word       = stash_entry_word[index];
          element_word.valid = stash_entry_valid[index];
        end
      end
      element_position = LOCATION_W'(32'(element_entry) << STASH_SHIFT);
      element_ahead = inflight_write[NEWEST].valid && inflight_write[NEWEST].location.stash &&
          (32'(inflight_write[NEWEST].location.index) == 32'(element_entry));
    end else begin
      element_position = element_entry[LOCATION_W-1:0];
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (32'(element_position[LOCATION_W-1-:WAY_W]) == way) begin
          element_word = view_word_s19[way];
        end
      end
      element_ahead = inflight_write[NEWEST].valid && !inflight_write[NEWEST].location.stash &&
          ({inflight_write[NEWEST].location.way, inflight_write[NEWEST].location.bucket} ==
           element_position);
    end
    if (element_ahead) begin
      element_word = inflight_write[NEWEST].word;
    end
    element_last_visit = timebase_epoch - epoch_t'(!(element_position < timebase_sweep_ptr));
    element_distance = element_last_visit - element_word.expiry;
    element_live = !element_no_location && element_word.valid && element_distance[EPOCH_W-1];
    element_applies = element_live && (element_word.mode == MODE_COMPRESS);
    element_count = '0;
    element_count[GCNT_FB_IGNORE_NO_CTX] = !element_live;
    element_count[GCNT_FB_IGNORE_NOT_COMP] = element_live && !element_applies;
  end

  feedback_location :
  assert property (feedback_s19 && !element_no_location && !element_stash |->
                   front_item_s19.bucket[0] == element_position[BUCKET_W-1:0])
  else $error("pmap_lookup: element of context %h read another bucket", front_maint_s19.ctx_id);

  feedback_never_writes :
  assert property (feedback_s19 |-> !decide_write_s19.valid)
  else $error("pmap_lookup: element of context %h wrote the key table", front_maint_s19.ctx_id);

  feedback_never_learns :
  assert property (feedback_s19 |->
                   !decide_result_s19.hit && !decide_result_s19.learned &&
                   !decide_result_s19.no_room && !decide_result_s19.timed_out &&
                   !decide_event_s19.learn && !decide_event_s19.no_room &&
                   !decide_maint_result_s19.valid)
  else
    $error("pmap_lookup: element of context %h learned or raised an event", front_maint_s19.ctx_id);

  feedback_applies :
  assert property (feedback_s19 |-> decide_result_s19.ctx_valid == element_applies)
  else
    $error(
        "pmap_lookup: element of context %h ctx_valid %0d, newest word valid %0d mode %0d",
        front_maint_s19.ctx_id,
        decide_result_s19.ctx_valid,
        element_word.valid,
        element_word.mode
    );

  feedback_context :
  assert property (feedback_s19 && decide_result_s19.ctx_valid |->
                   decide_result_s19.ctx_id == front_maint_s19.ctx_id)
  else $error("pmap_lookup: element handed on with context %h", decide_result_s19.ctx_id);

  readout_never_applies :
  assert property ((front_item_s19.op == OP_READOUT) && !front_item_s19.feedback |->
                   !decide_result_s19.ctx_valid)
  else $error("pmap_lookup: a readout handed a context to the engine");

  feedback_count_reason :
  assert property (decide_fb_count_s19 == (feedback_s19 ? element_count : '0))
  else
    $error(
        "pmap_lookup: element count %b, expected %b",
        decide_fb_count_s19,
        feedback_s19 ? element_count : '0
    );

  // counted once, in the cycle after an enabled decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_count_due_q <= '0;
    end else begin
      fb_count_due_q <= (pipe_en && feedback_s19) ? element_count : '0;
    end
  end

  feedback_counted_once :
  assert property (lookup_ctrl_fb_count == fb_count_due_q)
  else
    $error(
        "pmap_lookup: element count output %b, expected %b", lookup_ctrl_fb_count, fb_count_due_q
    );

  cover property (pipe_en && feedback_s19 && decide_result_s19.ctx_valid && element_ahead);
  cover property (pipe_en && feedback_s19 && element_word.valid && !element_live &&
                  !element_no_location);
  cover property (pipe_en && feedback_s19 && (element_count[GCNT_FB_IGNORE_NOT_COMP]));

  // coverage of the forwarding paths
  cover property (inflight_write[NEWEST].valid && key_op(front_item_s19.op) && hit_s19);
  cover property (decide_result_s19.learned && inflight_write[NEWEST].valid);
  cover property (decide_result_s19.timed_out);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pmap_lookup pmap_lookup_checker u_pmap_lookup_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .pipe_en                         (pipe_en),
    .timebase_epoch                  (timebase_epoch),
    .timebase_sweep_ptr              (timebase_sweep_ptr),
    .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
    .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
    .time_table_epoch_s18            (time_table_epoch_s18),
    .time_stash_epoch_s18            (time_stash_epoch_s18),
    .time_epoch_s19                  (time_epoch_s19),
    .time_stepped_s19                (time_stepped_s19),
    .time_way_passed_s19             (time_way_passed_s19),
    .time_stash_passed_s19           (time_stash_passed_s19),
    .front_item_s16                  (front_item_s16),
    .front_item_s18                  (front_item_s18),
    .front_item_s19                  (front_item_s19),
    .front_ctrl_s19                  (front_ctrl_s19),
    .decide_ctrl_s19                 (decide_ctrl_s19),
    .inflight_write                  (inflight_write),
    .decide_write_s19                (decide_write_s19),
    .decide_result_s19               (decide_result_s19),
    .decide_live_way_s19             (decide_live_way_s19),
    .decide_live_stash_s19           (decide_live_stash_s19),
    .decide_first_agrees_s19         (decide_first_agrees_s19),
    .decide_ahead_timed_out_s19      (decide_ahead_timed_out_s19),
    .table_ram_wr_en                 (table_ram_wr_en),
    .table_ram_wr_addr               (table_ram_wr_addr),
    .table_ram_wr_data               (table_ram_wr_data),
    .table_overlay_word_s18          (table_overlay_word_s18),
    .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
    .lookup_timebase_invalidate      (lookup_timebase_invalidate),
    .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
    .front_maint_s19                 (front_maint_s19),
    .table_read_any                  (|u_table.read_enable_q),
    .table_read_all                  (&u_table.read_enable_q),
    .decide_event_s19                (decide_event_s19),
    .decide_maint_result_s19         (decide_maint_result_s19),
    .decide_fb_count_s19             (decide_fb_count_s19),
    .lookup_ctrl_fb_count            (lookup_ctrl_fb_count),
    .stash_entry_valid               (u_stash.entry_valid),
    .stash_entry_word                (u_stash.entry_word)
);
