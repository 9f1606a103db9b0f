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
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     pipe_en,
    // only the operation and learned bit of S25 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t                               engine_comp_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     engine_comp_pred_same_s24,
    input  logic             [  CTX_FORWARD_DEPTH:0] engine_comp_forward_s24,
    input  ctx_final_t       [CTX_FORWARD_DEPTH-1:0] engine_comp_final,
    input  ctx_comp_packet_t                         prep_comp_packet_s24,
    input  ctx_comp_typed_t                          prep_comp_typed_s24,
    input  ctx_comp_body_t                           prep_comp_body_s24,
    output ctx_final_t                               comp_engine_final_s25,
    output ctx_comp_result_t                         ctx_compress_result_s25,
    output ctx_word_t                                comp_engine_found_s25,
    output logic                                     comp_engine_start_s25
);

  // rows: the packet ahead applied its update, left the state unchanged, or a start
  localparam int unsigned ROW_APPLIED = 0;
  localparam int unsigned ROW_UNCHANGED = 1;
  localparam int unsigned ROW_START = 2;
  localparam int unsigned FIT_ROWS = 2;

  typedef logic [1:0] row_t;

  ctx_op_e op_s25;
  logic    learned_s25;

  assign op_s25      = engine_comp_slot[CTX_WRITE_STAGE].op;
  assign learned_s25 = engine_comp_slot[CTX_WRITE_STAGE].learned;

  // s25 registers of the packet ahead, read at s24 by the packet behind
  ctx_comp_packet_t                                  packet_s25;
  ctx_comp_body_t   [CTX_COMP_ROWS-1:0]              row_body_s25;
  ctx_comp_body_t   [CTX_COMP_ROWS-1:0]              next_body_s25;
  ctx_comp_typed_t                                   unchanged_typed_s25;
  logic             [     FIT_ROWS-1:0][FORMATS-1:0] fit_s25;
  logic             [CTX_COMP_ROWS-1:0]              dynamic_change_s25;
  logic             [CTX_COMP_ROWS-1:0]              offset_change_s25;
  logic             [CTX_COMP_ROWS-1:0]              count_zero_s25;
  logic                                              due_unchanged_s25;
  ctx_value_t       [CTX_COMP_ROWS-1:0]              sn_s25;
  ctx_value_t       [CTX_COMP_ROWS-1:0]              did_s25;
  logic                                              pred_same_s25;

  // s26 registers of the packet two ahead
  logic                                              applied_s26;
  logic                                              ir_s26;
  ctx_comp_typed_t                                   typed_s26;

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
    return body;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // s25 row choice of the packet there, shared with the packet behind at s24
  row_t            found_row_s25;
  row_t            effective_row_s25;
  ctx_comp_typed_t found_typed_s25;
  ctx_comp_typed_t effective_typed_s25;
  logic            restart_s25;

  always_comb begin
    if (learned_s25) begin
      found_row_s25 = row_t'(ROW_START);
    end else if (pred_same_s25 && applied_s26) begin
      found_row_s25 = row_t'(ROW_APPLIED);
    end else begin
      found_row_s25 = row_t'(ROW_UNCHANGED);
    end

    case (found_row_s25)
      row_t'(ROW_APPLIED):   found_typed_s25 = typed_s26;
      row_t'(ROW_UNCHANGED): found_typed_s25 = unchanged_typed_s25;
      default:               found_typed_s25 = start_typed(packet_s25);
    endcase

    // none with no update to repeat is how a control insert leaves an entry
    restart_s25 = (found_row_s25 != row_t'(ROW_START)) &&
        (found_typed_s25.state == MACHINE_NONE) && (found_typed_s25.update_repeat == '0);
    effective_row_s25 = restart_s25 ? row_t'(ROW_START) : found_row_s25;
    effective_typed_s25 = restart_s25 ? start_typed(packet_s25) : found_typed_s25;
  end

  // s24: states the packet ahead can leave
  ctx_comp_body_t  ahead_next_body;
  ctx_comp_body_t  ahead_found_body;
  ctx_comp_typed_t ahead_found_typed;

  always_comb begin
    ahead_next_body   = next_body_s25[effective_row_s25];
    ahead_found_body  = row_body_s25[found_row_s25];
    ahead_found_typed = found_typed_s25;
    if (op_s25 == CTX_OP_INSERT) begin
      ahead_next_body   = '0;
      ahead_found_body  = '0;
      ahead_found_typed = '0;
    end
  end

  // s24: forwarded state when the packet ahead is another context
  ctx_comp_body_t  forward_body;
  ctx_comp_typed_t forward_typed;

  always_comb begin
    forward_body  = prep_comp_body_s24;
    forward_typed = prep_comp_typed_s24;
    for (int depth = CTX_FORWARD_DEPTH - 1; depth >= 0; depth--) begin
      if (engine_comp_forward_s24[depth]) begin
        forward_typed           = comp_typed(engine_comp_final[depth].word);
        forward_body            = comp_body(engine_comp_final[depth].word, 1'b0);
        forward_body.sn.gaps    = engine_comp_final[depth].sn_gaps;
        forward_body.ts.gaps    = engine_comp_final[depth].ts_gaps;
        forward_body.ip_id_next = engine_comp_final[depth].ip_id_next;
      end
    end
  end

  // s24: the three rows
  ctx_comp_packet_t                     packet_s24;
  ctx_comp_body_t   [CTX_COMP_ROWS-1:0] row_body_s24;
  ctx_comp_typed_t                      unchanged_typed_s24;

  assign packet_s24 = prep_comp_packet_s24;

  always_comb begin
    row_body_s24[ROW_APPLIED]   = ahead_next_body;
    row_body_s24[ROW_UNCHANGED] = engine_comp_pred_same_s24 ? ahead_found_body : forward_body;
    row_body_s24[ROW_START]     = start_body(packet_s24);
    unchanged_typed_s24         = engine_comp_pred_same_s24 ? ahead_found_typed : forward_typed;
  end

  // s24: each row's update and tests, one add deep
  ctx_comp_body_t [CTX_COMP_ROWS-1:0]              next_body_s24;
  logic           [     FIT_ROWS-1:0][FORMATS-1:0] fit_s24;
  logic           [CTX_COMP_ROWS-1:0]              dynamic_change_s24;
  logic           [CTX_COMP_ROWS-1:0]              offset_change_s24;
  logic           [CTX_COMP_ROWS-1:0]              count_zero_s24;
  ctx_value_t     [CTX_COMP_ROWS-1:0]              sn_s24;
  ctx_value_t     [CTX_COMP_ROWS-1:0]              did_s24;
  logic                                            due_unchanged_s24;

  assign due_unchanged_s24 = packet_s24.refresh_timed && period_due(
      packet_s24.now_less_period, packet_s24.now, unchanged_typed_s24.refresh_time
  );

  for (genvar row = 0; row < CTX_COMP_ROWS; row++) begin : g_row
    ctx_comp_body_t body;
    ctx_repeat_t    count_next;
    logic           complete;
    logic           empty_next;
    ctx_track_t     sn_track;
    ctx_track_t     ts_track;

    assign body = row_body_s24[row];

    // the master sequence number follows the last one
    assign sn_s24[row] = packet_s24.master ? body.residue + 1'b1 : packet_s24.sn;
    assign did_s24[row] = !packet_s24.master ? packet_s24.did :
        (packet_s24.ipv6 ? '0 : packet_s24.ip_id_before - body.residue);

    assign count_next = body.block_count + 1'b1;
    assign complete = count_next == packet_s24.loss_window;
    assign empty_next = complete || (count_next == '0);

    pmap_ctx_engine_track u_sn_track (
        .row_track          (body.sn),
        .block_fresh        (body.block_count == '0),
        .block_complete     (complete),
        .block_empty_next   (empty_next),
        .value              (sn_s24[row]),
        .value_delta        (packet_s24.master ? ctx_value_t'(1) : packet_s24.sn),
        .value_delta_negated(packet_s24.sn_negated),
        .move_anchor        (packet_s24.master),
        .next_track         (sn_track)
    );

    pmap_ctx_engine_track u_ts_track (
        .row_track          (body.ts),
        .block_fresh        (body.block_count == '0),
        .block_complete     (complete),
        .block_empty_next   (empty_next),
        .value              (packet_s24.ts),
        .value_delta        (packet_s24.ts),
        .value_delta_negated(packet_s24.ts_negated),
        .move_anchor        (1'b0),
        .next_track         (ts_track)
    );

    always_comb begin
      next_body_s24[row] = body;
      next_body_s24[row].block_count = complete ? '0 : count_next;
      next_body_s24[row].df = packet_s24.df;
      next_body_s24[row].padding = packet_s24.padding;
      next_body_s24[row].checksum_present = packet_s24.checksum_present;
      next_body_s24[row].payload_type = packet_s24.payload_type;
      next_body_s24[row].refresh_count    = ((packet_s24.refresh_packets == '0) ||
                                            (body.refresh_count == packet_s24.refresh_last)) ? '0 :
          body.refresh_count + 1'b1;
      next_body_s24[row].sn = sn_track;
      next_body_s24[row].ts = ts_track;
      next_body_s24[row].dts = packet_s24.dts;
      next_body_s24[row].did = did_s24[row];
      next_body_s24[row].residue = packet_s24.master ? sn_s24[row] : packet_s24.residue;
      next_body_s24[row].tos = packet_s24.tos;
      next_body_s24[row].ttl = packet_s24.ttl;
      next_body_s24[row].ip_id_next = packet_s24.ip_id_after;
    end

    assign dynamic_change_s24[row] = (packet_s24.tos != body.tos) ||
        (packet_s24.ttl != body.ttl) || (packet_s24.df != body.df) ||
        (packet_s24.checksum_present != body.checksum_present) ||
        (packet_s24.padding != body.padding) || (packet_s24.payload_type != body.payload_type) ||
        (!packet_s24.master && (packet_s24.residue != body.residue));

    assign offset_change_s24[row] = packet_s24.master ?
        (!packet_s24.ipv6 && (packet_s24.ip_id != body.ip_id_next)) :
        ((packet_s24.dts != body.dts) || (packet_s24.did != body.did));

    assign count_zero_s24[row] = body.refresh_count == '0;

    if (row < FIT_ROWS) begin : g_fit
      logic [FORMATS-1:0] fit;

      pmap_ctx_engine_fit u_fit (
          .sn_gaps  (body.sn.gaps),
          .ts_gaps  (body.ts.gaps),
          .sn_offset(packet_s24.sn_offset),
          .ts_offset(packet_s24.ts_offset),
          .sn_width (packet_s24.sn_width),
          .ts_width (packet_s24.ts_width),
          .fit      (fit)
      );

      assign fit_s24[row] = fit & packet_s24.static_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_same_s25 <= 1'b0;
    end else if (pipe_en) begin
      pred_same_s25 <= engine_comp_pred_same_s24;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      packet_s25          <= packet_s24;
      row_body_s25        <= row_body_s24;
      next_body_s25       <= next_body_s24;
      unchanged_typed_s25 <= unchanged_typed_s24;
      fit_s25             <= fit_s24;
      dynamic_change_s25  <= dynamic_change_s24;
      offset_change_s25   <= offset_change_s24;
      count_zero_s25      <= count_zero_s24;
      due_unchanged_s25   <= due_unchanged_s24;
      sn_s25              <= sn_s24;
      did_s25             <= did_s24;
    end
  end

  // s25: the sequential steps on the chosen row, selects and small counters only
  ctx_comp_typed_t                step_typed;
  logic                           refresh_due;
  logic                           due_time;
  logic            [ FORMATS-1:0] format_fit;
  logic                           any_fit;
  logic            [FORMAT_W-1:0] first_fit;
  comp_type_e                     packet_type;
  logic                           carries_offsets;
  logic                           growth_ok;
  ctx_comp_typed_t                applied_typed;
  logic                           applied;

  always_comb begin
    step_typed = effective_typed_s25;
    if (dynamic_change_s25[effective_row_s25]) begin
      step_typed.update_repeat = packet_s25.loss_window;
      if (step_typed.state == MACHINE_FULL) begin
        step_typed.state = MACHINE_STATIC;
      end
    end
    if (offset_change_s25[effective_row_s25]) begin
      step_typed.offset_repeat = packet_s25.loss_window;
    end

    case (effective_row_s25)
      row_t'(ROW_APPLIED):   due_time = ir_s26 ? packet_s25.due_after_ahead : due_unchanged_s25;
      row_t'(ROW_UNCHANGED): due_time = due_unchanged_s25;
      default:               due_time = 1'b0;
    endcase
    refresh_due = (count_zero_s25[effective_row_s25] && (packet_s25.refresh_packets != '0)) ||
        due_time;

    format_fit = '0;
    if (effective_row_s25 != row_t'(ROW_START)) begin
      format_fit = fit_s25[effective_row_s25[0]] &
          ((step_typed.offset_repeat == '0) ? '1 : packet_s25.carries_offsets);
    end
    any_fit   = |format_fit;
    first_fit = '0;
    for (int unsigned format = FORMATS; format > 0; format--) begin
      if (format_fit[format-1]) begin
        first_fit = FORMAT_W'(format - 1);
      end
    end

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
        carries_offsets = packet_s25.carries_offsets[first_fit];
        growth_ok       = !packet_s25.growth_format[first_fit];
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
    applied = growth_ok;

    applied_typed = step_typed;
    if ((packet_type != COMP_TYPE_COMPRESSED) && (step_typed.update_repeat != '0)) begin
      applied_typed.update_repeat = step_typed.update_repeat - 1'b1;
      if (step_typed.update_repeat == ctx_repeat_t'(1)) begin
        applied_typed.state = MACHINE_FULL;
      end
    end
    if (carries_offsets && (step_typed.offset_repeat != '0)) begin
      applied_typed.offset_repeat = step_typed.offset_repeat - 1'b1;
    end
    if (packet_type == COMP_TYPE_IR) begin
      applied_typed.refresh_time = packet_s25.now;
    end
  end

  // s25: state after the packet; a passed packet leaves it as found, start state included
  ctx_comp_typed_t final_typed;
  ctx_comp_body_t  final_body;

  always_comb begin
    if (applied) begin
      final_typed = applied_typed;
      final_body  = next_body_s25[effective_row_s25];
    end else begin
      final_typed = found_typed_s25;
      final_body  = row_body_s25[found_row_s25];
    end
    comp_engine_final_s25.word       = comp_word(final_typed, final_body);
    comp_engine_final_s25.sn_gaps    = final_body.sn.gaps;
    comp_engine_final_s25.ts_gaps    = final_body.ts.gaps;
    comp_engine_final_s25.ip_id_next = final_body.ip_id_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_s26 <= 1'b0;
      ir_s26      <= 1'b0;
      typed_s26   <= '0;
    end else if (pipe_en) begin
      applied_s26 <= (op_s25 == CTX_OP_INSERT) || applied;
      ir_s26      <= (op_s25 == CTX_OP_COMPRESS) && (packet_type == COMP_TYPE_IR);
      typed_s26   <= (op_s25 == CTX_OP_INSERT) ? '0 : applied_typed;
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
    ctx_compress_result_s25.sn  = sn_s25[effective_row_s25];
    ctx_compress_result_s25.did = did_s25[effective_row_s25];
  end

  // observation for the checker
  assign comp_engine_found_s25 = comp_word(found_typed_s25, row_body_s25[found_row_s25]);
  assign comp_engine_start_s25 = effective_row_s25 == row_t'(ROW_START);

endmodule
