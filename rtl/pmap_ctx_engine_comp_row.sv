module pmap_ctx_engine_comp_row
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
#(
    parameter bit FIT = 1'b1
) (
    // the packet's own typed fields and stage-25 facts are not the row's
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_comp_packet_t               packet,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_comp_body_t                 row_body,
    input  logic                           row_full,
    output ctx_comp_body_t                 row_next_body,
    output logic             [FORMATS-1:0] row_fit,
    output logic                           row_dynamic_change,
    output logic                           row_checksum_change,
    output logic                           row_offset_change,
    output logic                           row_count_due,
    output ctx_value_t                     row_sn,
    output ctx_value_t                     row_did,
    output ctx_comp_events_t               row_events
);

  logic          reliable;
  ctx_repeat_t   count_step;
  ctx_repeat_t   count_next;
  logic          complete;
  logic          empty_next;
  ctx_track_t    sn_track;
  ctx_ts_track_t ts_track;

  assign reliable = row_body.mode == FB_MODE_R;

  // the master sequence number follows the last one
  assign row_sn = packet.master ? row_body.residue + 1'b1 : packet.sn;
  assign row_did = !packet.master ? packet.did :
      (packet.ipv6 ? '0 : packet.ip_id_before - row_body.residue);

  // in R the current block only grows to L, and only a confirming ACK closes it
  assign count_step = row_body.block_count + 1'b1;
  assign count_next = (reliable && (row_body.block_count >= packet.loss_window)) ?
      row_body.block_count : count_step;
  // count + 1 >= L without the add, so that a count of 31 cannot wrap to zero
  assign complete = !reliable &&
      ((row_body.block_count >= packet.loss_window) || (count_step == packet.loss_window));
  assign empty_next = complete || (count_next == '0);

  pmap_ctx_engine_track u_sn_track (
      .row_track          (row_body.sn),
      .block_fresh        (row_body.block_count == '0),
      .block_complete     (complete),
      .block_empty_next   (empty_next),
      .value              (row_sn),
      .value_delta        (packet.master ? ctx_value_t'(1) : packet.sn),
      .value_delta_negated(packet.sn_negated),
      .move_anchor        (packet.master),
      .next_track         (sn_track)
  );

  pmap_ctx_engine_track #(
      .value_t(ctx_ts_t),
      .gaps_t (ctx_ts_gaps_t),
      .track_t(ctx_ts_track_t)
  ) u_ts_track (
      .row_track          (row_body.ts),
      .block_fresh        (row_body.block_count == '0),
      .block_complete     (complete),
      .block_empty_next   (empty_next),
      .value              (packet.ts),
      .value_delta        (packet.ts),
      .value_delta_negated(packet.ts_negated),
      .move_anchor        (1'b0),
      .next_track         (ts_track)
  );

  // packet checks
  logic dynamic_change;
  logic offset_change;

  assign dynamic_change = (packet.tos != row_body.tos) || (packet.ttl != row_body.ttl) ||
      (packet.df != row_body.df) || (packet.checksum_present != row_body.checksum_present) ||
      (packet.padding != row_body.padding) || (packet.payload_type != row_body.payload_type) ||
      (!packet.master && (packet.residue != row_body.residue));

  assign offset_change = packet.master ?
      (!packet.ipv6 && (packet.ip_id != row_body.ip_id_next)) :
      ((packet.dts != row_body.dts) || (packet.did != row_body.did));

  // Elements and inserts take their state from their own path at S25, so these outcomes matter
  // only to packets.
  assign row_dynamic_change = dynamic_change;
  assign row_checksum_change = packet.checksum_present != row_body.checksum_present;
  assign row_offset_change = offset_change;

  // a commit can lower N below a live count, which then refreshes at once
  assign row_count_due = (row_body.refresh_count == '0) ||
      (row_body.refresh_count >= packet.refresh_packets);

  // unacknowledged count and the limits of R
  logic                         unack_full;
  logic       [CTX_UNACK_W-1:0] unack_step;
  logic                         limit;
  logic                         unconfirmed;
  ctx_value_t                   sn_after;

  assign unack_full = row_body.unack == CTX_UNACK_W'(CTX_UNACK_LIMIT);
  assign unack_step = unack_full ? row_body.unack : row_body.unack + 1'b1;

  // The limit takes the state of the row before the packet ahead. A full R context only
  // reaches the limit count when nothing changed its state since the count last restarted.
  assign limit = reliable && row_full && unack_full && !dynamic_change;
  assign unconfirmed = packet.loss_zero ||
      (!dynamic_change && (row_body.unack >= CTX_UNACK_W'(packet.unconfirmed_last)));
  assign sn_after = packet.master ? row_body.residue + ctx_value_t'(2) : packet.sn + 1'b1;

  // highest SN sent, and the pending SN of a change never at or below it
  logic       sn_past_high;
  ctx_value_t sent_high_next;
  ctx_value_t high_after;
  ctx_value_t pending_change;
  ctx_value_t pending_limit;

  // The master SN is the residue plus one, so its distance to high + 1 is residue - high.
  assign sn_past_high = packet.master ? above(
      row_body.residue - row_body.sent_high
  ) : above(
      packet.sn + ~row_body.sent_high
  );
  assign sent_high_next = sn_past_high ? row_sn : row_body.sent_high;
  assign high_after = row_body.sent_high + 1'b1;
  assign pending_change = sn_past_high ? row_sn : high_after;
  assign pending_limit = sn_past_high ? sn_after : high_after;

  // feedback element against the row
  logic     element_zero_nack;
  logic     element_applies;
  fb_mode_e element_mode;
  logic     mode_change;
  fb_mode_e mode_after;
  logic     bidirectional;
  logic     in_range;
  logic     confirm;
  logic     nack;
  logic     static_nack;
  logic     moved_down;
  logic     rotate;

  assign element_zero_nack = (packet.element_kind == FB_STATIC_NACK) && (packet.element_tag == '0);
  assign element_applies = (packet.element_tag == row_body.tag) || element_zero_nack;
  assign element_mode = element_zero_nack ? row_body.mode : packet.element_mode;
  assign mode_change = element_applies && (element_mode != row_body.mode);
  assign mode_after = mode_change ? element_mode : row_body.mode;
  assign bidirectional = (mode_after == FB_MODE_O) || (mode_after == FB_MODE_R);

  assign in_range = above(
      packet.element_sn - row_body.pending
  ) && above(
      row_body.sent_high - packet.element_sn
  );
  assign confirm = element_applies && (packet.element_kind == FB_ACK) && bidirectional &&
      !mode_change && in_range;
  assign nack = element_applies && (packet.element_kind == FB_NACK) && bidirectional;
  assign static_nack = element_applies && (packet.element_kind == FB_STATIC_NACK) && bidirectional;
  assign moved_down = mode_change || nack || static_nack;
  assign rotate = confirm && (mode_after == FB_MODE_R) && (row_body.block_count != '0) && above(
      packet.element_sn - row_body.sn.current.low
  ) && above(
      row_body.sn.current.high - packet.element_sn
  ) && above(
      packet.element_sn + ~row_body.sn.previous.high
  );

  // rotation makes the current block the previous one, its span taken from its gaps
  ctx_track_t    sn_rotated;
  ctx_ts_track_t ts_rotated;

  always_comb begin
    sn_rotated                    = row_body.sn;
    sn_rotated.previous           = row_body.sn.current;
    sn_rotated.gaps.previous_low  = row_body.sn.gaps.current_low;
    sn_rotated.gaps.previous_high = row_body.sn.gaps.current_high;
    sn_rotated.gaps.low           = row_body.sn.gaps.current_low;
    sn_rotated.gaps.high          = row_body.sn.gaps.current_high;
    sn_rotated.gaps.span          = row_body.sn.gaps.current_low - row_body.sn.gaps.current_high;
    ts_rotated                    = row_body.ts;
    ts_rotated.previous           = row_body.ts.current;
    ts_rotated.gaps.previous_low  = row_body.ts.gaps.current_low;
    ts_rotated.gaps.previous_high = row_body.ts.gaps.current_high;
    ts_rotated.gaps.low           = row_body.ts.gaps.current_low;
    ts_rotated.gaps.high          = row_body.ts.gaps.current_high;
    ts_rotated.gaps.span          = row_body.ts.gaps.current_low - row_body.ts.gaps.current_high;
  end

  // both blocks of a packet at the limit hold only its own values
  ctx_track_t    sn_own;
  ctx_ts_track_t ts_own;
  ctx_value_t    sn_own_gap;

  always_comb begin
    sn_own_gap = packet.master ? '0 : packet.sn_negated;
    sn_own.current = '{high: row_sn, low: row_sn};
    sn_own.previous = '{high: row_sn, low: row_sn};
    sn_own.gaps = '{
        current_low: sn_own_gap,
        current_high: sn_own_gap,
        previous_low: sn_own_gap,
        previous_high: sn_own_gap,
        low: sn_own_gap,
        high: sn_own_gap,
        span: '0
    };
    ts_own.current = '{high: packet.ts, low: packet.ts};
    ts_own.previous = '{high: packet.ts, low: packet.ts};
    ts_own.gaps = '{
        current_low: packet.ts_negated,
        current_high: packet.ts_negated,
        previous_low: packet.ts_negated,
        previous_high: packet.ts_negated,
        low: packet.ts_negated,
        high: packet.ts_negated,
        span: '0
    };
  end

  // next body by operation
  always_comb begin
    if (packet.insert) begin
      row_next_body = '0;
      row_next_body.ip_id_next = ctx_value_t'(1);
      row_next_body.tag = packet.insert_comp ? next_tag(row_body.tag) : '0;
    end else if (packet.feedback) begin
      row_next_body = row_body;
      row_next_body.mode = mode_after;
      if (confirm) begin
        row_next_body.pending = packet.element_sn;
      end else if (moved_down) begin
        row_next_body.pending = high_after;
      end
      if (confirm || moved_down) begin
        row_next_body.unack = '0;
      end
      if (rotate) begin
        row_next_body.block_count = '0;
        row_next_body.sn = sn_rotated;
        row_next_body.ts = ts_rotated;
      end
    end else begin
      row_next_body = row_body;
      row_next_body.block_count = (complete || limit) ? '0 : count_next;
      row_next_body.df = packet.df;
      row_next_body.padding = packet.padding;
      row_next_body.checksum_present = packet.checksum_present;
      row_next_body.payload_type = packet.payload_type;
      row_next_body.refresh_count = ((packet.refresh_packets == '0) ||
                                     (row_body.refresh_count >= packet.refresh_last)) ? '0 :
          row_body.refresh_count + 1'b1;
      row_next_body.sn = limit ? sn_own : sn_track;
      row_next_body.ts = limit ? ts_own : ts_track;
      row_next_body.dts = packet.dts;
      row_next_body.did = row_did;
      row_next_body.residue = packet.master ? row_sn : packet.residue;
      row_next_body.tos = packet.tos;
      row_next_body.ttl = packet.ttl;
      row_next_body.ip_id_next = packet.ip_id_after;
      row_next_body.sent_high = sent_high_next;
      if (limit) begin
        row_next_body.pending = pending_limit;
      end else if (dynamic_change || offset_change) begin
        row_next_body.pending = pending_change;
      end
      if (limit) begin
        row_next_body.unack = '0;
      end else if (dynamic_change) begin
        row_next_body.unack = CTX_UNACK_W'(1);
      end else begin
        row_next_body.unack = unack_step;
      end
    end
  end

  always_comb begin
    row_events             = '0;
    row_events.tag_next    = next_tag(row_body.tag);
    row_events.reliable    = packet.feedback ? (mode_after == FB_MODE_R) : reliable;
    row_events.limit       = limit;
    row_events.unconfirmed = unconfirmed;
    if (packet.feedback) begin
      row_events.stale = !element_applies ||
          ((packet.element_kind == FB_ACK) && bidirectional && !confirm && !mode_change);
      row_events.mode_change = mode_change;
      row_events.confirm = confirm;
      row_events.nack = nack;
      row_events.static_nack = static_nack;
    end
  end

  if (FIT) begin : g_fit
    logic [FORMATS-1:0] fit;

    pmap_ctx_engine_fit u_fit (
        .sn_gaps  (row_body.sn.gaps),
        .ts_gaps  (row_body.ts.gaps),
        .sn_offset(packet.sn_offset),
        .ts_offset(packet.ts_offset),
        .sn_width (packet.sn_width),
        .ts_width (packet.ts_width),
        .fit      (fit)
    );

    assign row_fit = fit & packet.static_ok;
  end else begin : g_no_fit
    assign row_fit = '0;
  end

endmodule
