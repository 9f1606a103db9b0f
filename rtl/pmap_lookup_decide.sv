module pmap_lookup_decide
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  epoch_t                               time_decide_epoch_s19,
    input  logic                                 time_decide_stepped_s19,
    input  logic               [       WAYS-1:0] time_decide_way_passed_s19,
    input  logic               [STASH_DEPTH-1:0] time_decide_stash_passed_s19,
    input  logic               [       WAYS-1:0] time_decide_ahead_passed_s19,
    input  lookup_item_t                         front_item_s19,
    input  pkt_ctrl_t                            front_ctrl_s19,
    input  logic                                 crc_lookup_ir_fail_s19,
    input  logic               [       WAYS-1:0] ahead_decide_same_bucket_s19,
    input  logic                                 ahead_decide_key_equal_s19,
    input  lookup_context_t                      ahead_decide_context_s19,
    input  lookup_candidate_t  [       WAYS-1:0] table_decide_candidate_s19,
    input  logic                                 table_decide_found_s19,
    input  logic               [      WAY_W-1:0] table_decide_way_s19,
    input  lookup_word_t                         table_decide_word_s19,
    input  lookup_context_t                      table_decide_context_s19,
    input  lookup_candidate_t  [STASH_DEPTH-1:0] stash_decide_candidate_s19,
    input  logic                                 stash_decide_found_s19,
    input  logic               [    STASH_W-1:0] stash_decide_index_s19,
    input  lookup_word_t                         stash_decide_word_s19,
    input  lookup_context_t                      stash_decide_context_s19,
    input  lookup_write_t                        inflight_decide_write_s19,
    output logic               [       WAYS-1:0] decide_live_way_s19,
    output logic               [STASH_DEPTH-1:0] decide_live_stash_s19,
    output logic                                 decide_first_agrees_s19,
    output logic                                 decide_ahead_timed_out_s19,
    output lookup_result_t                       decide_result_s19,
    output pkt_ctrl_t                            decide_ctrl_s19,
    output lookup_write_t                        decide_write_s19,
    output lookup_event_t                        decide_event_s19,
    output maint_result_t                        decide_maint_result_s19,
    output global_count_mask_t                   decide_fb_count_s19
);

  localparam int unsigned STASH_FLAG_BIT = CTX_ID_W - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  lookup_item_t  item;
  /* verilator lint_on UNUSEDSIGNAL */
  lookup_write_t ahead;

  assign item  = front_item_s19;
  assign ahead = inflight_decide_write_s19;

  // sweep as this stage sees it, from flags registered at S18
  logic                   epoch_stepped;
  logic [       WAYS-1:0] way_passed;
  logic [STASH_DEPTH-1:0] stash_passed;

  assign epoch_stepped = time_decide_stepped_s19;
  assign way_passed    = time_decide_way_passed_s19;
  assign stash_passed  = time_decide_stash_passed_s19;

  // flags were taken against the epoch of S18, the last visit is one back
  // unless the pointer has passed the position
  function automatic logic timed_out_now(input signs_t timed_out, input logic last_visit_now);
    if (epoch_stepped && last_visit_now) begin
      return timed_out[2];
    end else if (epoch_stepped || last_visit_now) begin
      return timed_out[1];
    end
    return timed_out[0];
  endfunction

  // The write ahead stored the epoch of its own last visit plus one plus its
  // timeout, so it has timed out only with a zero timeout and one visit since.
  function automatic logic ahead_timed_out(input logic ahead_passed);
    logic visited_since;
    visited_since = epoch_stepped ?
        (ahead_passed == ahead.passed) : (ahead_passed && !ahead.passed);
    return ahead.zero_timeout && visited_since;
  endfunction

  // the pointer against the location of the write ahead
  logic ahead_passed_now;

  always_comb begin
    ahead_passed_now = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (32'(ahead.location.way) == way) begin
        ahead_passed_now = time_decide_ahead_passed_s19[way];
      end
    end
    if (ahead.location.stash) begin
      ahead_passed_now = 1'b0;
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        if (32'(ahead.location.index) == index) begin
          ahead_passed_now = stash_passed[index];
        end
      end
    end
  end

  // candidates after the write ahead
  logic [       WAYS-1:0] ahead_way;
  logic [       WAYS-1:0] way_valid;
  logic [       WAYS-1:0] way_match;
  logic [       WAYS-1:0] way_timed_out;
  logic [STASH_DEPTH-1:0] ahead_stash;
  logic [STASH_DEPTH-1:0] stash_valid;
  logic [STASH_DEPTH-1:0] stash_match;
  logic [STASH_DEPTH-1:0] stash_timed_out;
  logic                   ahead_gone;
  logic                   ahead_expired;

  assign ahead_gone = (ahead.kind == WRITE_CLEAR);
  assign ahead_expired = ahead_timed_out(ahead_passed_now);
  assign decide_ahead_timed_out_s19 = ahead_expired;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      ahead_way[way] = ahead.valid && !ahead.location.stash &&
          (32'(ahead.location.way) == way) && ahead_decide_same_bucket_s19[way];
      if (ahead_way[way]) begin
        way_valid[way]     = !ahead_gone;
        way_match[way]     = !ahead_gone && ahead_decide_key_equal_s19;
        way_timed_out[way] = ahead_expired;
      end else begin
        way_valid[way] = table_decide_candidate_s19[way].valid;
        way_match[way] = table_decide_candidate_s19[way].match;
        way_timed_out[way] =
            timed_out_now(table_decide_candidate_s19[way].timed_out, way_passed[way]);
      end
    end

    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      ahead_stash[index] = ahead.valid && ahead.location.stash &&
          (32'(ahead.location.index) == index);
      if (ahead_stash[index]) begin
        stash_valid[index]     = !ahead_gone;
        stash_match[index]     = !ahead_gone && ahead_decide_key_equal_s19;
        stash_timed_out[index] = ahead_expired;
      end else begin
        stash_valid[index] = stash_decide_candidate_s19[index].valid;
        stash_match[index] = stash_decide_candidate_s19[index].match;
        stash_timed_out[index] =
            timed_out_now(stash_decide_candidate_s19[index].timed_out, stash_passed[index]);
      end
    end
  end

  // hit and free location
  logic [       WAYS-1:0] way_free;
  logic [STASH_DEPTH-1:0] stash_free;
  logic                   stale;
  logic                   hit_way;
  logic                   hit_stash;
  logic [      WAY_W-1:0] hit_way_index;
  logic [    STASH_W-1:0] hit_stash_index;
  logic                   free_way;
  logic                   free_stash;
  logic [      WAY_W-1:0] free_way_index;
  logic [    STASH_W-1:0] free_stash_index;

  assign decide_live_way_s19 = way_valid & way_match & ~way_timed_out;
  assign decide_live_stash_s19 = stash_valid & stash_match & ~stash_timed_out;
  assign way_free = ~way_valid | way_timed_out;
  assign stash_free = ~stash_valid | stash_timed_out;
  assign stale = |(way_valid & way_match & way_timed_out) |
      |(stash_valid & stash_match & stash_timed_out);

  always_comb begin
    hit_way        = 1'b0;
    hit_way_index  = '0;
    free_way       = 1'b0;
    free_way_index = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (decide_live_way_s19[way]) begin
        hit_way       = 1'b1;
        hit_way_index = WAY_W'(unsigned'(way));
      end
      if (way_free[way]) begin
        free_way       = 1'b1;
        free_way_index = WAY_W'(unsigned'(way));
      end
    end

    hit_stash        = 1'b0;
    hit_stash_index  = '0;
    free_stash       = 1'b0;
    free_stash_index = '0;
    for (int index = STASH_DEPTH - 1; index >= 0; index--) begin
      if (decide_live_stash_s19[index]) begin
        hit_stash       = 1'b1;
        hit_stash_index = STASH_W'(unsigned'(index));
      end
      if (stash_free[index]) begin
        free_stash       = 1'b1;
        free_stash_index = STASH_W'(unsigned'(index));
      end
    end
  end

  // the hit is the first valid match seen at S18 unless the write ahead made it
  logic             hit;
  lookup_location_t hit_location;
  lookup_word_t     hit_word;
  lookup_context_t  hit_context;
  logic             hit_from_ahead;

  assign hit = hit_way || hit_stash;

  always_comb begin
    hit_location        = '0;
    hit_location.stash  = !hit_way;
    hit_location.way    = hit_way_index;
    hit_location.bucket = item.bucket[hit_way_index];
    hit_location.index  = hit_stash_index;
    if (hit_way) begin
      hit_from_ahead = ahead_way[hit_way_index];
      hit_word = table_decide_word_s19;
      hit_context = table_decide_context_s19;
      decide_first_agrees_s19 = hit_from_ahead ||
          (table_decide_found_s19 && (table_decide_way_s19 == hit_way_index));
    end else begin
      hit_from_ahead = ahead_stash[hit_stash_index];
      hit_word = stash_decide_word_s19;
      hit_context = stash_decide_context_s19;
      decide_first_agrees_s19 = hit_from_ahead || !hit_stash ||
          (stash_decide_found_s19 && (stash_decide_index_s19 == hit_stash_index));
    end
    if (hit_from_ahead) begin
      hit_word = ahead.word;
      if (ahead.kind == WRITE_OWN) begin
        hit_context = ahead_decide_context_s19;
      end
    end
  end

  logic             free;
  lookup_location_t free_location;

  assign free = free_way || free_stash;

  always_comb begin
    free_location        = '0;
    free_location.stash  = !free_way;
    free_location.way    = free_way_index;
    free_location.bucket = item.bucket[free_way_index];
    free_location.index  = free_stash_index;
  end

  // addressed location of a readout or invalidate
  logic         target_from_ahead;
  lookup_word_t target_word;

  always_comb begin
    if (item.target.stash) begin
      target_from_ahead = ahead_stash[item.target.index];
      target_word       = stash_decide_word_s19;
    end else begin
      target_from_ahead = ahead_way[item.target.way];
      target_word       = table_decide_word_s19;
    end
    if (target_from_ahead) begin
      target_word = ahead.word;
    end
  end

  // feedback element against the newest word of its location
  // The element reads the registered candidates and compares its location with
  // the write ahead itself, to keep its loads off the nets of the hit decision.
  logic         candidate_valid;
  signs_t       candidate_signs;
  logic         target_passed;
  logic         target_same_bucket;
  logic         target_ahead;
  logic         target_valid;
  logic         target_timed_out;
  logic   [1:0] target_mode;
  logic         feedback;
  logic         feedback_no_context;
  logic         feedback_not_compression;
  logic         feedback_applied;

  always_comb begin
    candidate_valid    = 1'b0;
    candidate_signs    = '0;
    target_passed      = 1'b0;
    target_same_bucket = 1'b0;
    if (item.target.stash) begin
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        if (32'(item.target.index) == index) begin
          candidate_valid = stash_decide_candidate_s19[index].valid;
          candidate_signs = stash_decide_candidate_s19[index].timed_out;
          target_passed   = stash_passed[index];
        end
      end
      target_ahead = ahead.valid && ahead.location.stash &&
          (ahead.location.index == item.target.index);
      target_mode = stash_decide_word_s19.mode;
    end else begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (32'(item.target.way) == way) begin
          candidate_valid    = table_decide_candidate_s19[way].valid;
          candidate_signs    = table_decide_candidate_s19[way].timed_out;
          target_passed      = way_passed[way];
          target_same_bucket = ahead_decide_same_bucket_s19[way];
        end
      end
      target_ahead = ahead.valid && !ahead.location.stash &&
          (ahead.location.way == item.target.way) && target_same_bucket;
      target_mode = table_decide_word_s19.mode;
    end
    if (target_ahead) begin
      target_valid     = (ahead.kind != WRITE_CLEAR);
      target_timed_out = ahead_timed_out(target_passed);
      target_mode      = ahead.word.mode;
    end else begin
      target_valid     = candidate_valid;
      target_timed_out = timed_out_now(candidate_signs, target_passed);
    end
  end

  assign feedback = (item.op == OP_READOUT) && item.feedback;
  assign feedback_no_context = item.target_error || !target_valid || target_timed_out;
  assign feedback_not_compression = !feedback_no_context && (target_mode != MODE_COMPRESS);
  assign feedback_applied = feedback && !feedback_no_context && !feedback_not_compression;

  always_comb begin
    decide_fb_count_s19 = '0;
    decide_fb_count_s19[GCNT_FB_IGNORE_NO_CTX] = feedback && feedback_no_context;
    decide_fb_count_s19[GCNT_FB_IGNORE_NOT_COMP] = feedback && feedback_not_compression;
  end

  // outcome
  typedef enum logic [1:0] {
    ACTION_NONE  = 2'd0,
    ACTION_TOUCH = 2'd1,
    ACTION_OWN   = 2'd2,
    ACTION_CLEAR = 2'd3
  } action_e;

  action_e          action;
  lookup_location_t action_location;
  logic             use_context_timeout;
  logic             learned;
  logic             no_room;
  logic             dropped;
  reason_e          drop_reason;
  logic             timeout_cleared;

  always_comb begin
    action              = ACTION_NONE;
    action_location     = hit_location;
    use_context_timeout = 1'b0;
    learned             = 1'b0;
    no_room             = 1'b0;
    dropped             = 1'b0;
    drop_reason         = REASON_NONE;
    timeout_cleared     = 1'b0;

    case (item.op)
      OP_COMPRESS, OP_DECOMP_IR: begin
        if ((item.op == OP_DECOMP_IR) && crc_lookup_ir_fail_s19) begin
          dropped     = 1'b1;
          drop_reason = REASON_DROP_CRC;
        end else if (!item.length_pass) begin
          dropped     = 1'b1;
          drop_reason = REASON_DROP_LENGTH;
        end else if (hit) begin
          action = (item.op == OP_DECOMP_IR) ? ACTION_OWN : ACTION_TOUCH;
        end else if (free) begin
          action          = ACTION_OWN;
          action_location = free_location;
          learned         = 1'b1;
        end else begin
          no_room = 1'b1;
        end
      end
      OP_DECOMP_OTHER: begin
        if (!hit) begin
          dropped     = 1'b1;
          drop_reason = REASON_DROP_NO_CTX;
        end else if (!hit_context.verdict.pass) begin
          dropped     = 1'b1;
          drop_reason = hit_context.verdict.format_pass ? REASON_DROP_LENGTH : REASON_DROP_FORMAT;
        end else begin
          action              = ACTION_TOUCH;
          use_context_timeout = 1'b1;
        end
      end
      OP_INSERT: begin
        if (hit) begin
          action = ACTION_OWN;
        end else if (free) begin
          action          = ACTION_OWN;
          action_location = free_location;
          learned         = 1'b1;
        end else begin
          no_room = 1'b1;
        end
      end
      OP_DELETE: begin
        if (hit) begin
          action = ACTION_CLEAR;
        end
      end
      OP_READOUT: begin
        action_location = item.target;
      end
      OP_INVALIDATE: begin
        action_location = item.target;
        if (target_word.valid && (target_word.expiry == item.probe.expiry)) begin
          action          = ACTION_CLEAR;
          timeout_cleared = 1'b1;
        end
      end
      OP_NONE: begin
      end
      default: begin
      end
    endcase
  end

  // expiry of a touch or a new entry: every sum and position compare is made
  // beside the choice of location, which then only selects among them
  epoch_t own_base;
  epoch_t table_base;
  epoch_t stash_base;
  epoch_t ahead_base;
  logic   own_zero;
  logic   context_zero;
  epoch_t hit_base;
  logic   action_passed;
  epoch_t action_base;
  logic   action_zero;
  epoch_t action_expiry;

  assign own_base   = time_decide_epoch_s19 + epoch_t'(item.timeout);
  assign table_base = time_decide_epoch_s19 + epoch_t'(table_decide_context_s19.timeout);
  assign stash_base = time_decide_epoch_s19 + epoch_t'(stash_decide_context_s19.timeout);
  assign ahead_base = time_decide_epoch_s19 + epoch_t'(ahead_decide_context_s19.timeout);
  assign own_zero   = (item.timeout == '0);

  always_comb begin
    hit_base = hit_way ? table_base : stash_base;
    if (hit_from_ahead && (ahead.kind == WRITE_OWN)) begin
      hit_base = ahead_base;
    end
  end

  assign context_zero = (hit_context.timeout == '0);
  assign action_base  = use_context_timeout ? hit_base : own_base;
  assign action_zero  = use_context_timeout ? context_zero : own_zero;

  always_comb begin
    if (learned) begin
      action_passed = free_way ? way_passed[free_way_index] : stash_passed[free_stash_index];
    end else begin
      action_passed = hit_way ? way_passed[hit_way_index] : stash_passed[hit_stash_index];
    end
  end

  assign action_expiry = action_base + epoch_t'(action_passed);

  always_comb begin
    decide_write_s19              = '0;
    decide_write_s19.valid        = (action != ACTION_NONE);
    decide_write_s19.location     = action_location;
    decide_write_s19.zero_timeout = action_zero;
    decide_write_s19.passed       = action_passed;
    case (action)
      ACTION_TOUCH: begin
        decide_write_s19.kind = WRITE_TOUCH;
        decide_write_s19.word = hit_word;
      end
      ACTION_OWN: begin
        decide_write_s19.kind = WRITE_OWN;
        decide_write_s19.word = item.probe;
      end
      ACTION_NONE, ACTION_CLEAR: begin
        decide_write_s19.kind = WRITE_CLEAR;
      end
      default: begin
        decide_write_s19.kind = WRITE_CLEAR;
      end
    endcase
    if ((action == ACTION_TOUCH) || (action == ACTION_OWN)) begin
      decide_write_s19.word.valid  = 1'b1;
      decide_write_s19.word.expiry = action_expiry;
    end
  end

  // result for the context engine
  ctx_id_t action_ctx_id;
  logic    key_operation;
  logic    action_ctx_valid;

  always_comb begin
    action_ctx_id = '0;
    if (action_location.stash) begin
      action_ctx_id[STASH_FLAG_BIT] = 1'b1;
      action_ctx_id[STASH_W-1:0]    = action_location.index;
    end else begin
      action_ctx_id[LOCATION_W-1:0] = {action_location.way, action_location.bucket};
    end
  end

  assign key_operation = (item.op == OP_COMPRESS) || (item.op == OP_DECOMP_IR) ||
      (item.op == OP_DECOMP_OTHER) || (item.op == OP_INSERT) || (item.op == OP_DELETE);

  // The key and context selects follow the action alone, so the element's
  // term reaches only the valid bit and adds no depth to them.
  assign action_ctx_valid = (action == ACTION_TOUCH) || (action == ACTION_OWN);

  always_comb begin
    decide_result_s19           = '0;
    decide_result_s19.valid     = (item.op != OP_NONE);
    decide_result_s19.hit       = key_operation && hit;
    decide_result_s19.learned   = learned;
    decide_result_s19.no_room   = no_room;
    decide_result_s19.timed_out = key_operation && !hit && stale;
    decide_result_s19.ctx_valid = action_ctx_valid || feedback_applied;
    if (action_ctx_valid) begin
      decide_result_s19.ctx_id = action_ctx_id;
      decide_result_s19.key    = word_to_sw(decide_write_s19.word);
    end
    case (item.op)
      OP_DELETE: begin
        if (hit) begin
          decide_result_s19.ctx_id = action_ctx_id;
        end
      end
      OP_INVALIDATE: begin
        decide_result_s19.hit    = timeout_cleared;
        decide_result_s19.ctx_id = action_ctx_id;
      end
      OP_READOUT: begin
        decide_result_s19.readout_error = item.target_error;
        decide_result_s19.ctx_id = action_ctx_id;
        if (!item.target_error) begin
          decide_result_s19.key = word_to_sw(target_word);
        end
      end
      OP_NONE, OP_COMPRESS, OP_DECOMP_IR, OP_DECOMP_OTHER, OP_INSERT: begin
      end
      default: begin
      end
    endcase
  end

  // outcome of a control insert or delete
  always_comb begin
    decide_maint_result_s19 = '0;
    decide_maint_result_s19.valid = (item.op == OP_INSERT) || (item.op == OP_DELETE);
    decide_maint_result_s19.present = decide_maint_result_s19.valid && hit;
    decide_maint_result_s19.placed  = decide_maint_result_s19.valid &&
        ((action == ACTION_OWN) || (action == ACTION_CLEAR));
    if (decide_maint_result_s19.placed) begin
      decide_maint_result_s19.ctx_id = action_ctx_id;
    end
  end

  // packet control
  logic packet;

  assign packet = (item.op == OP_COMPRESS) || (item.op == OP_DECOMP_IR) ||
      (item.op == OP_DECOMP_OTHER);

  always_comb begin
    decide_ctrl_s19 = front_ctrl_s19;
    if (packet) begin
      decide_ctrl_s19.ctx_valid = decide_result_s19.ctx_valid;
      decide_ctrl_s19.ctx_id    = decide_result_s19.ctx_id;
      if (dropped) begin
        decide_ctrl_s19.drop   = 1'b1;
        decide_ctrl_s19.reason = drop_reason;
      end else if (no_room) begin
        decide_ctrl_s19.mode   = MODE_PASS;
        decide_ctrl_s19.reason = REASON_PASS_NO_ROOM;
      end
    end
  end

  // counter events
  always_comb begin
    decide_event_s19.learn   = packet && learned;
    decide_event_s19.port    = item.port;
    decide_event_s19.no_room = no_room;
  end

endmodule
