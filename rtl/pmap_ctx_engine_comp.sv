module pmap_ctx_engine_comp
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_result_t;
  import pmap_compress_pkg::comp_type_e;
  import pmap_compress_pkg::comp_state_e;
  import pmap_compress_pkg::COMP_TYPE_COMPRESSED;
  import pmap_compress_pkg::COMP_TYPE_IR_DYN;
  import pmap_compress_pkg::COMP_TYPE_IR;
  import pmap_compress_pkg::COMP_TYPE_UNUSED;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       rst_n_sample,
    input  logic                                       pipe_en,
    // only the operation and learned bit of S23 and S24 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t                                 engine_comp_slot,
    input  ctx_slot_t                                  engine_comp_slot_next_s23,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       engine_comp_pred_same_s23,
    input  logic               [  CTX_FORWARD_DEPTH:0] engine_comp_forward_s23,
    input  ctx_final_t         [CTX_FORWARD_DEPTH-1:0] engine_comp_final,
    input  ctx_comp_packet_t                           prep_comp_packet_s24,
    input  ctx_comp_typed_t                            prep_comp_typed_s24,
    input  ctx_comp_body_t                             prep_comp_body_s24,
    output ctx_final_t                                 comp_engine_final_s25,
    output ctx_comp_result_t                           ctx_compress_result_s25,
    output ctx_word_t                                  comp_engine_found_s25,
    output logic                                       comp_engine_start_s25,
    output global_count_mask_t                         comp_engine_fb_count
);

  // rows: the packet ahead applied its update, left the state unchanged, or a start
  localparam int unsigned ROW_APPLIED = 0;
  localparam int unsigned ROW_UNCHANGED = 1;
  localparam int unsigned ROW_START = 2;

  // S24 candidates: the next body of each row of the packet ahead, its found row A, its
  // found row U or S (zeros after an insert), and the forwarded state
  localparam int unsigned CANDIDATE_FOUND = CTX_COMP_ROWS;
  localparam int unsigned CANDIDATE_OTHER = CTX_COMP_ROWS + 1;
  localparam int unsigned CANDIDATE_FORWARD = CTX_COMP_ROWS + 2;
  localparam int unsigned CANDIDATES = CTX_COMP_ROWS + 3;

  // ways of the applied row: the next bodies of the packet ahead
  localparam int unsigned APPLIED_WAYS = CTX_COMP_ROWS;

  // ways of the unchanged row
  localparam int unsigned UNCHANGED_FOUND = 0;
  localparam int unsigned UNCHANGED_OTHER = 1;
  localparam int unsigned UNCHANGED_FORWARD = 2;
  localparam int unsigned UNCHANGED_WAYS = 3;

  // ways of the other candidate
  localparam int unsigned OTHER_UNCHANGED = 0;
  localparam int unsigned OTHER_START = 1;
  localparam int unsigned OTHER_WAYS = 2;

  typedef logic [CTX_COMP_ROWS-1:0] row_select_t;

  // row results besides the next body
  typedef struct packed {
    logic [FORMATS-1:0] fit;
    logic               dynamic_change;
    logic               checksum_change;
    logic               offset_change;
    logic               count_due;
    ctx_value_t         sn;
    ctx_value_t         did;
    ctx_comp_events_t   events;
  } row_outcome_t;

  typedef struct packed {
    ctx_comp_body_t body;
    ctx_comp_body_t next_body;
    row_outcome_t   outcome;
  } row_work_t;

  typedef struct packed {
    row_work_t       work;
    ctx_comp_typed_t typed;
    logic            due;
    logic            restart;
  } found_work_t;

  typedef struct packed {
    ctx_comp_body_t  body;
    ctx_comp_typed_t typed;
  } found_state_t;

  typedef struct packed {
    row_outcome_t outcome;
    logic         due;
  } effective_t;

  // Own copies of the operation fields, registered from the stage before, so the loop
  // does not load the engine's slot registers. They hold the complement, so that the
  // slot register with the same inputs cannot be merged into them.
  typedef struct packed {
    logic [$bits(ctx_op_e)-1:0] op_s24;
    logic                       learned_s24;
    logic [$bits(ctx_op_e)-1:0] op_s25;
  } operation_t;

  operation_t operation_n;
  ctx_op_e    op_s24;
  ctx_op_e    op_s25;
  logic       learned_s24;

  // cleared by the sampled reset, because it reaches the state write pins
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      operation_n <= '1;
    end else if (pipe_en) begin
      operation_n <= ~operation_t'{
          op_s24: engine_comp_slot_next_s23.op,
          learned_s24: engine_comp_slot_next_s23.learned,
          op_s25: engine_comp_slot[CTX_LOOP_STAGE].op
      };
    end
  end

  assign op_s24      = ctx_op_e'(~operation_n.op_s24);
  assign op_s25      = ctx_op_e'(~operation_n.op_s25);
  assign learned_s24 = !operation_n.learned_s24 && (op_s24 == CTX_OP_COMPRESS);

  // elements and inserts never restart; an element or insert always writes what it decided
  logic packet_op_s24;
  logic element_s25;
  logic insert_s25;
  logic ahead_comp;

  assign packet_op_s24 = op_s24 == CTX_OP_COMPRESS;
  assign element_s25   = op_s25 == CTX_OP_FEEDBACK;
  assign insert_s25    = op_s25 == CTX_OP_INSERT;
  assign ahead_comp    = (op_s25 == CTX_OP_COMPRESS) || element_s25 || insert_s25;

  // start state of a packet, from its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_comp_typed_t start_typed(input ctx_comp_packet_t packet);
    ctx_comp_typed_t typed;
    typed.state         = MACHINE_NONE;
    typed.update_repeat = packet.loss_window;
    typed.offset_repeat = '0;
    typed.refresh_time  = packet.now;
    return typed;
  endfunction

  function automatic ctx_comp_body_t start_body(input ctx_comp_packet_t packet);
    ctx_comp_body_t body;
    ctx_value_t    sn;
    ctx_value_t    sn_gap;
    sn = packet.master ? '0 : packet.sn;
    sn_gap = packet.master ? CTX_START_LAST_SN : packet.sn_negated;
    body.block_count = '0;
    body.df = packet.df;
    body.padding = packet.padding;
    body.checksum_present = packet.checksum_present;
    body.payload_type = packet.payload_type;
    body.refresh_count = '0;
    body.sn.current = '{high: sn, low: sn};
    body.sn.previous = '{high: sn, low: sn};
    body.sn.gaps = '{sn_gap, sn_gap, sn_gap, sn_gap, sn_gap, sn_gap, '0};
    body.ts.current = '{high: packet.ts, low: packet.ts};
    body.ts.previous = '{high: packet.ts, low: packet.ts};
    body.ts.gaps = '{
        packet.ts_negated,
        packet.ts_negated,
        packet.ts_negated,
        packet.ts_negated,
        packet.ts_negated,
        packet.ts_negated,
        '0
    };
    body.dts = packet.dts;
    body.did = packet.master ? packet.ip_id : packet.did;
    body.residue = packet.master ? CTX_START_LAST_SN : packet.residue;
    body.tos = packet.tos;
    body.ttl = packet.ttl;
    body.ip_id_next = packet.ip_id;
    body.mode = FB_MODE_U;
    body.tag = '0;
    body.pending = sn;
    body.unack = '0;
    body.sent_high = sn;
    return body;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // s25 registers of the packet ahead, read at s24 by the packet behind
  ctx_comp_packet_t                     packet_s25;
  ctx_comp_body_t   [CTX_COMP_ROWS-1:0] row_body_s25;
  ctx_comp_body_t   [CTX_COMP_ROWS-1:0] next_body_s25;
  row_outcome_t     [CTX_COMP_ROWS-1:0] outcome_s25;
  ctx_comp_typed_t                      unchanged_typed_s25;
  logic                                 due_unchanged_s25;

  // s26 registers of the packet two ahead
  logic                                 ir_s26;
  ctx_comp_typed_t                      typed_s26;

  // s25 outcome of the packet ahead, which the selects of the packet at s24 take
  logic                                 applied;
  ctx_comp_typed_t                      applied_typed;

  // s24: the other found state of the packet ahead, row U or its start, or zeros after an
  // insert; its select is registered from the slot at s24, so it waits for no outcome
  found_state_t     [   OTHER_WAYS-1:0] other_ways_s25;
  found_state_t                         other_state_s24;
  logic             [   OTHER_WAYS-1:0] other_select_s24;

  assign other_ways_s25[OTHER_UNCHANGED] = '{
          body: row_body_s25[ROW_UNCHANGED],
          typed: unchanged_typed_s25
      };
  assign other_ways_s25[OTHER_START] = '{
          body: row_body_s25[ROW_START],
          typed: start_typed(packet_s25)
      };

  always_comb begin
    other_select_s24                  = '0;
    other_select_s24[OTHER_START]     = learned_s24;
    other_select_s24[OTHER_UNCHANGED] = !learned_s24;
  end

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(found_state_t)),
      .WAYS (OTHER_WAYS)
  ) u_other_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(other_select_s24),
      .pick_ways       ($bits(other_ways_s25)'(other_ways_s25)),
      .pick_value      (other_state_s24)
  );

  // s24: forwarded state when the packet ahead is another context, picked by own copies of
  // the engine's one-hot select, memory word last
  found_state_t    [CTX_FORWARD_DEPTH:0] forward_ways_s24;
  found_state_t                          forward_state_s24;
  ctx_comp_body_t                        forward_body;
  ctx_comp_typed_t                       forward_typed;

  always_comb begin
    for (int unsigned depth = 0; depth < CTX_FORWARD_DEPTH; depth++) begin
      forward_ways_s24[depth].body = comp_body(engine_comp_final[depth].word, 1'b0);
      forward_ways_s24[depth].body.sn.gaps = engine_comp_final[depth].sn_gaps;
      forward_ways_s24[depth].body.ts.gaps = engine_comp_final[depth].ts_gaps;
      forward_ways_s24[depth].body.ip_id_next = engine_comp_final[depth].ip_id_next;
      forward_ways_s24[depth].typed = comp_typed(engine_comp_final[depth].word);
    end
    forward_ways_s24[CTX_FORWARD_DEPTH] = '{body: prep_comp_body_s24, typed: prep_comp_typed_s24};
  end

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(found_state_t)),
      .WAYS (CTX_FORWARD_DEPTH + 1)
  ) u_forward_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(engine_comp_forward_s23),
      .pick_ways       ($bits(forward_ways_s24)'(forward_ways_s24)),
      .pick_value      (forward_state_s24)
  );

  assign forward_body  = forward_state_s24.body;
  assign forward_typed = forward_state_s24.typed;

  // s24: the packet's update of every state the packet ahead can leave, and of its own
  // start state, each at most one add deep
  ctx_comp_packet_t                  packet_s24;
  ctx_comp_body_t   [CANDIDATES-1:0] candidate_body_s24;
  ctx_comp_body_t   [CANDIDATES-1:0] candidate_next_s24;
  row_outcome_t     [CANDIDATES-1:0] candidate_outcome_s24;
  ctx_comp_body_t                    start_body_s24;
  ctx_comp_body_t                    start_next_s24;
  row_outcome_t                      start_outcome_s24;

  assign packet_s24 = prep_comp_packet_s24;
  assign start_body_s24 = start_body(packet_s24);

  always_comb begin
    for (int unsigned row = 0; row < CTX_COMP_ROWS; row++) begin
      candidate_body_s24[row] = next_body_s25[row];
    end
    candidate_body_s24[CANDIDATE_FOUND]   = row_body_s25[ROW_APPLIED];
    candidate_body_s24[CANDIDATE_OTHER]   = other_state_s24.body;
    candidate_body_s24[CANDIDATE_FORWARD] = forward_body;
  end

  // full state of each candidate before the packet ahead, for the R limit
  ctx_comp_typed_t [CTX_COMP_ROWS-1:0] typed_ways_s25;
  logic            [   CANDIDATES-1:0] candidate_full_s24;

  always_comb begin
    for (int unsigned row = 0; row < CTX_COMP_ROWS; row++) begin
      candidate_full_s24[row] = typed_ways_s25[row].state == MACHINE_FULL;
    end
    candidate_full_s24[CANDIDATE_FOUND]   = typed_ways_s25[ROW_APPLIED].state == MACHINE_FULL;
    candidate_full_s24[CANDIDATE_OTHER]   = other_state_s24.typed.state == MACHINE_FULL;
    candidate_full_s24[CANDIDATE_FORWARD] = forward_typed.state == MACHINE_FULL;
  end

  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_candidate
    pmap_ctx_engine_comp_row #(
        .FIT(1'b1)
    ) u_row (
        .packet             (packet_s24),
        .row_body           (candidate_body_s24[candidate]),
        .row_full           (candidate_full_s24[candidate]),
        .row_next_body      (candidate_next_s24[candidate]),
        .row_fit            (candidate_outcome_s24[candidate].fit),
        .row_dynamic_change (candidate_outcome_s24[candidate].dynamic_change),
        .row_checksum_change(candidate_outcome_s24[candidate].checksum_change),
        .row_offset_change  (candidate_outcome_s24[candidate].offset_change),
        .row_count_due      (candidate_outcome_s24[candidate].count_due),
        .row_sn             (candidate_outcome_s24[candidate].sn),
        .row_did            (candidate_outcome_s24[candidate].did),
        .row_events         (candidate_outcome_s24[candidate].events)
    );
  end

  pmap_ctx_engine_comp_row #(
      .FIT(1'b0)
  ) u_start_row (
      .packet             (packet_s24),
      .row_body           (start_body_s24),
      .row_full           (1'b0),
      .row_next_body      (start_next_s24),
      .row_fit            (start_outcome_s24.fit),
      .row_dynamic_change (start_outcome_s24.dynamic_change),
      .row_checksum_change(start_outcome_s24.checksum_change),
      .row_offset_change  (start_outcome_s24.offset_change),
      .row_count_due      (start_outcome_s24.count_due),
      .row_sn             (start_outcome_s24.sn),
      .row_did            (start_outcome_s24.did),
      .row_events         (start_outcome_s24.events)
  );

  // s24: typed fields, time test and restart test of the found-state candidates
  ctx_comp_typed_t [UNCHANGED_WAYS-1:0] candidate_typed_s24;
  logic            [UNCHANGED_WAYS-1:0] candidate_due_s24;
  logic            [UNCHANGED_WAYS-1:0] candidate_restart_s24;

  assign candidate_typed_s24[UNCHANGED_FOUND]   = typed_s26;
  assign candidate_typed_s24[UNCHANGED_OTHER]   = other_state_s24.typed;
  assign candidate_typed_s24[UNCHANGED_FORWARD] = forward_typed;

  for (genvar way = 0; way < UNCHANGED_WAYS; way++) begin : g_typed
    assign candidate_due_s24[way] = packet_s24.refresh_timed && period_due(
        packet_s24.now_less_period, packet_s24.now, candidate_typed_s24[way].refresh_time
    );

    // none with no update to repeat is how a control insert leaves an entry
    assign candidate_restart_s24[way] = (candidate_typed_s24[way].state == MACHINE_NONE) &&
        (candidate_typed_s24[way].update_repeat == '0);
  end

  // s24: the applied row, picked by the registered row the packet ahead took
  row_work_t [APPLIED_WAYS-1:0] applied_ways_s24;
  row_work_t                    applied_work_s24;
  logic      [APPLIED_WAYS-1:0] applied_select_s24;

  always_comb begin
    for (int unsigned row = 0; row < CTX_COMP_ROWS; row++) begin
      applied_ways_s24[row] = '{
          body: next_body_s25[row],
          next_body: candidate_next_s24[row],
          outcome: candidate_outcome_s24[row]
      };
    end
  end

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(row_work_t)),
      .WAYS (APPLIED_WAYS)
  ) u_applied_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(applied_select_s24),
      .pick_ways       ($bits(applied_ways_s24)'(applied_ways_s24)),
      .pick_value      (applied_work_s24)
  );

  // s24: the unchanged row, picked by the registered found row of a same-context packet
  // ahead, or the forwarded state
  found_work_t [UNCHANGED_WAYS-1:0] unchanged_ways_s24;
  found_work_t                      unchanged_work_s24;
  logic        [UNCHANGED_WAYS-1:0] unchanged_select_s24;

  always_comb begin
    unchanged_ways_s24[UNCHANGED_FOUND] = '{
        work: '{
            body: candidate_body_s24[CANDIDATE_FOUND],
            next_body: candidate_next_s24[CANDIDATE_FOUND],
            outcome: candidate_outcome_s24[CANDIDATE_FOUND]
        },
        typed: candidate_typed_s24[UNCHANGED_FOUND],
        due: candidate_due_s24[UNCHANGED_FOUND],
        restart: candidate_restart_s24[UNCHANGED_FOUND]
    };
    unchanged_ways_s24[UNCHANGED_OTHER] = '{
        work: '{
            body: candidate_body_s24[CANDIDATE_OTHER],
            next_body: candidate_next_s24[CANDIDATE_OTHER],
            outcome: candidate_outcome_s24[CANDIDATE_OTHER]
        },
        typed: candidate_typed_s24[UNCHANGED_OTHER],
        due: candidate_due_s24[UNCHANGED_OTHER],
        restart: candidate_restart_s24[UNCHANGED_OTHER]
    };
    unchanged_ways_s24[UNCHANGED_FORWARD] = '{
        work: '{
            body: candidate_body_s24[CANDIDATE_FORWARD],
            next_body: candidate_next_s24[CANDIDATE_FORWARD],
            outcome: candidate_outcome_s24[CANDIDATE_FORWARD]
        },
        typed: candidate_typed_s24[UNCHANGED_FORWARD],
        due: candidate_due_s24[UNCHANGED_FORWARD],
        restart: candidate_restart_s24[UNCHANGED_FORWARD]
    };
  end

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(found_work_t)),
      .WAYS (UNCHANGED_WAYS)
  ) u_unchanged_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(unchanged_select_s24),
      .pick_ways       ($bits(unchanged_ways_s24)'(unchanged_ways_s24)),
      .pick_value      (unchanged_work_s24)
  );

  // s24: rows the packet takes at s25, registered from the outcome of the packet ahead; the
  // unchanged-row select of the packet behind takes its same-context bit from S23
  logic                        pred_same_s24;
  logic                        ahead_applied;
  logic                        ahead_restart;
  logic                        prior_applied_s24;
  logic                        prior_zero_s24;
  logic        [CTX_TAG_W-1:0] start_tag_s24;
  logic                        found_applied_s24;
  logic                        found_unchanged_s24;
  row_select_t                 found_select_s24;
  row_select_t                 effective_select_s24;

  always_comb begin
    ahead_applied = ahead_comp && applied;
    ahead_restart = (applied_typed.state == MACHINE_NONE) && (applied_typed.update_repeat == '0);
    prior_applied_s24 = pred_same_s24 && ahead_applied;
    prior_zero_s24 = pred_same_s24 && !ahead_comp;
    found_applied_s24 = !learned_s24 && prior_applied_s24;
    found_unchanged_s24 = !learned_s24 && !found_applied_s24;

    // a start takes the tag after the one its location last held; a decompressor state
    // ahead holds tag zero
    if (prior_zero_s24) begin
      start_tag_s24 = next_tag('0);
    end else if (prior_applied_s24) begin
      start_tag_s24 = applied_work_s24.outcome.events.tag_next;
    end else begin
      start_tag_s24 = unchanged_work_s24.work.outcome.events.tag_next;
    end

    found_select_s24 = '0;
    found_select_s24[ROW_APPLIED] = found_applied_s24;
    found_select_s24[ROW_UNCHANGED] = found_unchanged_s24;
    found_select_s24[ROW_START] = learned_s24;

    effective_select_s24 = '0;
    effective_select_s24[ROW_APPLIED] = found_applied_s24 && !(packet_op_s24 && ahead_restart);
    effective_select_s24[ROW_UNCHANGED] = found_unchanged_s24 &&
        !(packet_op_s24 && unchanged_work_s24.restart);
    effective_select_s24[ROW_START] = learned_s24 ||
        (packet_op_s24 && found_applied_s24 && ahead_restart) ||
        (packet_op_s24 && found_unchanged_s24 && unchanged_work_s24.restart);

    applied_select_s24 = effective_select_s24;
    unchanged_select_s24 = '0;
    if (!engine_comp_pred_same_s23) begin
      unchanged_select_s24[UNCHANGED_FORWARD] = 1'b1;
    end else if (found_applied_s24) begin
      unchanged_select_s24[UNCHANGED_FOUND] = 1'b1;
    end else begin
      unchanged_select_s24[UNCHANGED_OTHER] = 1'b1;
    end
  end

  ctx_comp_body_t start_found_s24;
  ctx_comp_body_t start_after_s24;

  always_comb begin
    start_found_s24     = start_body_s24;
    start_found_s24.tag = start_tag_s24;
    start_after_s24     = start_next_s24;
    start_after_s24.tag = start_tag_s24;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_same_s24 <= 1'b0;
    end else if (pipe_en) begin
      pred_same_s24 <= engine_comp_pred_same_s23;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      packet_s25                   <= packet_s24;
      row_body_s25[ROW_APPLIED]    <= applied_work_s24.body;
      row_body_s25[ROW_UNCHANGED]  <= unchanged_work_s24.work.body;
      row_body_s25[ROW_START]      <= start_found_s24;
      next_body_s25[ROW_APPLIED]   <= applied_work_s24.next_body;
      next_body_s25[ROW_UNCHANGED] <= unchanged_work_s24.work.next_body;
      next_body_s25[ROW_START]     <= start_after_s24;
      outcome_s25[ROW_APPLIED]     <= applied_work_s24.outcome;
      outcome_s25[ROW_UNCHANGED]   <= unchanged_work_s24.work.outcome;
      outcome_s25[ROW_START]       <= start_outcome_s24;
      unchanged_typed_s25          <= unchanged_work_s24.typed;
      due_unchanged_s25            <= unchanged_work_s24.due;
    end
  end

  // s25: rows picked by the registered selects
  effective_t      [CTX_COMP_ROWS-1:0] effective_ways_s25;
  ctx_comp_typed_t                     found_typed_s25;
  ctx_comp_typed_t                     effective_typed_s25;
  effective_t                          effective_s25;
  ctx_comp_body_t                      found_body_s25;
  ctx_comp_body_t                      effective_next_s25;
  logic                                start_s25;

  always_comb begin
    typed_ways_s25[ROW_APPLIED] = typed_s26;
    typed_ways_s25[ROW_UNCHANGED] = unchanged_typed_s25;
    typed_ways_s25[ROW_START] = start_typed(packet_s25);

    // the start row never fits, and a row A after an IR is timed from that IR
    effective_ways_s25[ROW_APPLIED] = '{
        outcome: outcome_s25[ROW_APPLIED],
        due: ir_s26 ? packet_s25.due_after_ahead : due_unchanged_s25
    };
    effective_ways_s25[ROW_UNCHANGED] = '{
        outcome: outcome_s25[ROW_UNCHANGED],
        due: due_unchanged_s25
    };
    effective_ways_s25[ROW_START] = '{outcome: outcome_s25[ROW_START], due: 1'b0};
    effective_ways_s25[ROW_START].outcome.fit = '0;
  end

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(ctx_comp_typed_t)),
      .WAYS (CTX_COMP_ROWS)
  ) u_found_typed_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(found_select_s24),
      .pick_ways       ($bits(typed_ways_s25)'(typed_ways_s25)),
      .pick_value      (found_typed_s25)
  );

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(ctx_comp_typed_t)),
      .WAYS (CTX_COMP_ROWS)
  ) u_effective_typed_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(effective_select_s24),
      .pick_ways       ($bits(typed_ways_s25)'(typed_ways_s25)),
      .pick_value      (effective_typed_s25)
  );

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(effective_t)),
      .WAYS (CTX_COMP_ROWS)
  ) u_effective_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(effective_select_s24),
      .pick_ways       ($bits(effective_ways_s25)'(effective_ways_s25)),
      .pick_value      (effective_s25)
  );

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(ctx_comp_body_t)),
      .WAYS (CTX_COMP_ROWS)
  ) u_found_body_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(found_select_s24),
      .pick_ways       ($bits(row_body_s25)'(row_body_s25)),
      .pick_value      (found_body_s25)
  );

  pmap_ctx_engine_comp_pick #(
      .WIDTH($bits(ctx_comp_body_t)),
      .WAYS (CTX_COMP_ROWS)
  ) u_effective_next_pick (
      .clk             (clk),
      .rst_n_sample    (rst_n_sample),
      .pipe_en         (pipe_en),
      .pick_select_next(effective_select_s24),
      .pick_ways       ($bits(next_body_s25)'(next_body_s25)),
      .pick_value      (effective_next_s25)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s25 <= 1'b0;
    end else if (pipe_en) begin
      start_s25 <= effective_select_s24[ROW_START];
    end
  end

  // s25: first fit with and without the offset repeat, formed from registers alone so that
  // the typed fields only select between them
  function automatic logic [FORMAT_W-1:0] lowest_format(input logic [FORMATS-1:0] fits);
    logic [FORMAT_W-1:0] lowest;
    lowest = '0;
    for (int unsigned format = FORMATS; format > 0; format--) begin
      if (fits[format-1]) begin
        lowest = FORMAT_W'(format - 1);
      end
    end
    return lowest;
  endfunction

  logic [ FORMATS-1:0] offset_fit;
  logic [FORMAT_W-1:0] first_fit_any;
  logic [FORMAT_W-1:0] first_fit_offsets;

  logic                growth_any;
  logic                growth_offsets;
  logic                carries_any;

  assign offset_fit        = effective_s25.outcome.fit & packet_s25.carries_offsets;
  assign first_fit_any     = lowest_format(effective_s25.outcome.fit);
  assign first_fit_offsets = lowest_format(offset_fit);
  assign growth_any        = packet_s25.growth_format[first_fit_any];
  assign growth_offsets    = packet_s25.growth_format[first_fit_offsets];
  assign carries_any       = packet_s25.carries_offsets[first_fit_any];

  // s25: the sequential steps on the chosen row, selects and small counters only
  ctx_comp_typed_t                 step_typed;
  ctx_comp_typed_t                 packet_typed;
  ctx_comp_typed_t                 element_typed;
  // the tag of the row after the effective one is the start row's concern
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_comp_events_t                events;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            refresh_due;
  logic                            offsets_free;
  logic                            any_fit;
  logic             [FORMAT_W-1:0] first_fit;
  comp_type_e                      packet_type;
  logic                            carries_offsets;
  logic                            growth_ok;

  assign events = effective_s25.outcome.events;

  always_comb begin
    step_typed = effective_typed_s25;
    if (effective_s25.outcome.dynamic_change) begin
      step_typed.update_repeat = packet_s25.loss_window;
      if (step_typed.state == MACHINE_FULL) begin
        step_typed.state = MACHINE_STATIC;
      end
    end

    // The far end keeps the checksum flag in its key word, which only an IR writes.
    if (effective_s25.outcome.checksum_change) begin
      step_typed.state = MACHINE_NONE;
    end

    if (effective_s25.outcome.offset_change) begin
      step_typed.offset_repeat = packet_s25.loss_window;
    end

    refresh_due = (effective_s25.outcome.count_due && (packet_s25.refresh_packets != '0)) ||
        effective_s25.due;

    offsets_free = step_typed.offset_repeat == '0;
    any_fit = offsets_free ? |effective_s25.outcome.fit : |offset_fit;
    first_fit = offsets_free ? first_fit_any : first_fit_offsets;

    if ((step_typed.state == MACHINE_NONE) || refresh_due) begin
      packet_type = COMP_TYPE_IR;
    end else if ((step_typed.state == MACHINE_STATIC) || !any_fit) begin
      packet_type = COMP_TYPE_IR_DYN;
    end else begin
      packet_type = COMP_TYPE_COMPRESSED;
    end

    case (packet_type)
      COMP_TYPE_IR: begin
        carries_offsets = 1'b1;
        growth_ok       = !packet_s25.growth_ir;
      end
      COMP_TYPE_IR_DYN: begin
        carries_offsets = 1'b1;
        growth_ok       = !packet_s25.growth_ir_dyn;
      end
      COMP_TYPE_COMPRESSED: begin
        carries_offsets = offsets_free ? carries_any : 1'b1;
        growth_ok       = offsets_free ? !growth_any : !growth_offsets;
      end
      COMP_TYPE_UNUSED: begin
        carries_offsets = 1'b0;
        growth_ok       = 1'b0;
      end
      default: begin
        carries_offsets = 1'b0;
        growth_ok       = 1'b0;
      end
    endcase
    applied = growth_ok || element_s25 || insert_s25;

    // in R only a confirming ACK clears the repeats and makes the state full
    packet_typed = step_typed;
    if (!events.reliable && (packet_type != COMP_TYPE_COMPRESSED) &&
        (step_typed.update_repeat != '0)) begin
      packet_typed.update_repeat = step_typed.update_repeat - 1'b1;
      if (step_typed.update_repeat == ctx_repeat_t'(1)) begin
        packet_typed.state = MACHINE_FULL;
      end
    end
    if (!events.reliable && carries_offsets && (step_typed.offset_repeat != '0)) begin
      packet_typed.offset_repeat = step_typed.offset_repeat - 1'b1;
    end
    if (packet_type == COMP_TYPE_IR) begin
      packet_typed.refresh_time = packet_s25.now;
    end
    if (events.limit) begin
      packet_typed.state = MACHINE_STATIC;
      packet_typed.update_repeat = packet_s25.loss_window;
    end
    if (events.reliable && events.unconfirmed && (step_typed.state == MACHINE_STATIC)) begin
      packet_typed.state = MACHINE_NONE;
    end

    // a mode change first, then the element's kind under the new mode
    element_typed = effective_typed_s25;
    if (events.mode_change) begin
      if (element_typed.state == MACHINE_FULL) begin
        element_typed.state = MACHINE_STATIC;
      end
      element_typed.update_repeat = packet_s25.loss_window;
    end
    if (events.confirm) begin
      element_typed.state = MACHINE_FULL;
      element_typed.update_repeat = '0;
      if (events.reliable) begin
        element_typed.offset_repeat = '0;
      end
    end
    if (events.nack) begin
      if (element_typed.state == MACHINE_FULL) begin
        element_typed.state = MACHINE_STATIC;
      end
      element_typed.update_repeat = packet_s25.loss_window;
    end
    if (events.static_nack) begin
      element_typed.state = MACHINE_NONE;
      element_typed.update_repeat = packet_s25.loss_window;
    end

    if (insert_s25) begin
      applied_typed = '0;
    end else if (element_s25) begin
      applied_typed = element_typed;
    end else begin
      applied_typed = packet_typed;
    end
  end

  // s25: state after the packet; a passed packet leaves it as found, start state included
  ctx_comp_typed_t final_typed;
  ctx_comp_body_t  final_body;

  always_comb begin
    if (applied) begin
      final_typed = applied_typed;
      final_body  = effective_next_s25;
    end else begin
      final_typed = found_typed_s25;
      final_body  = found_body_s25;
    end
    comp_engine_final_s25.word       = comp_word(final_typed, final_body);
    comp_engine_final_s25.sn_gaps    = final_body.sn.gaps;
    comp_engine_final_s25.ts_gaps    = final_body.ts.gaps;
    comp_engine_final_s25.ip_id_next = final_body.ip_id_next;
  end

  // cleared by the sampled reset, because it reaches the state write pins
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      ir_s26    <= 1'b0;
      typed_s26 <= '0;
    end else if (pipe_en) begin
      ir_s26    <= (op_s25 == CTX_OP_COMPRESS) && (packet_type == COMP_TYPE_IR);
      typed_s26 <= applied_typed;
    end
  end

  // outcome for the packing; the state is the one the type was chosen from
  always_comb begin
    ctx_compress_result_s25             = '0;
    ctx_compress_result_s25.valid       = op_s25 == CTX_OP_COMPRESS;
    ctx_compress_result_s25.state       = comp_state_e'(step_typed.state);
    ctx_compress_result_s25.packet_type = packet_type;
    case (packet_type)
      COMP_TYPE_IR:         ctx_compress_result_s25.format = packet_s25.ir_format;
      COMP_TYPE_IR_DYN:     ctx_compress_result_s25.format = packet_s25.ir_dyn_format;
      COMP_TYPE_COMPRESSED: ctx_compress_result_s25.format = first_fit;
      COMP_TYPE_UNUSED:     ctx_compress_result_s25.format = first_fit;
      default:              ctx_compress_result_s25.format = first_fit;
    endcase
    ctx_compress_result_s25.sn = effective_s25.outcome.sn;
    ctx_compress_result_s25.did = effective_s25.outcome.did;
    ctx_compress_result_s25.mode = final_body.mode;
    ctx_compress_result_s25.incarnation = final_body.tag;
  end

  // element counts, one registered pulse per enabled element
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_engine_fb_count <= '0;
    end else begin
      comp_engine_fb_count <= '0;
      if (pipe_en && element_s25) begin
        comp_engine_fb_count[GCNT_FB_IGNORE_STALE] <= events.stale;
        comp_engine_fb_count[GCNT_MODE_CHANGES]    <= events.mode_change;
      end
    end
  end

  // observation for the checker
  assign comp_engine_found_s25 = comp_word(found_typed_s25, found_body_s25);
  assign comp_engine_start_s25 = start_s25;

endmodule
