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
    output ctx_comp_body_t                 row_next_body,
    output logic             [FORMATS-1:0] row_fit,
    output logic                           row_dynamic_change,
    output logic                           row_checksum_change,
    output logic                           row_offset_change,
    output logic                           row_count_due,
    output ctx_value_t                     row_sn,
    output ctx_value_t                     row_did
);

  ctx_repeat_t   count_next;
  logic          complete;
  logic          empty_next;
  ctx_track_t    sn_track;
  ctx_ts_track_t ts_track;

  // the master sequence number follows the last one
  assign row_sn = packet.master ? row_body.residue + 1'b1 : packet.sn;
  assign row_did = !packet.master ? packet.did :
      (packet.ipv6 ? '0 : packet.ip_id_before - row_body.residue);

  assign count_next = row_body.block_count + 1'b1;
  assign complete = count_next == packet.loss_window;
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

  always_comb begin
    row_next_body = row_body;
    row_next_body.block_count = complete ? '0 : count_next;
    row_next_body.df = packet.df;
    row_next_body.padding = packet.padding;
    row_next_body.checksum_present = packet.checksum_present;
    row_next_body.payload_type = packet.payload_type;
    row_next_body.refresh_count = ((packet.refresh_packets == '0) ||
                                   (row_body.refresh_count >= packet.refresh_last)) ? '0 :
        row_body.refresh_count + 1'b1;
    row_next_body.sn = sn_track;
    row_next_body.ts = ts_track;
    row_next_body.dts = packet.dts;
    row_next_body.did = row_did;
    row_next_body.residue = packet.master ? row_sn : packet.residue;
    row_next_body.tos = packet.tos;
    row_next_body.ttl = packet.ttl;
    row_next_body.ip_id_next = packet.ip_id_after;
  end

  assign row_dynamic_change = (packet.tos != row_body.tos) || (packet.ttl != row_body.ttl) ||
      (packet.df != row_body.df) || (packet.checksum_present != row_body.checksum_present) ||
      (packet.padding != row_body.padding) || (packet.payload_type != row_body.payload_type) ||
      (!packet.master && (packet.residue != row_body.residue));

  assign row_checksum_change = packet.checksum_present != row_body.checksum_present;

  assign row_offset_change = packet.master ?
      (!packet.ipv6 && (packet.ip_id != row_body.ip_id_next)) :
      ((packet.dts != row_body.dts) || (packet.did != row_body.did));

  // a commit can lower N below a live count, which then refreshes at once
  assign row_count_due = (row_body.refresh_count == '0) ||
      (row_body.refresh_count >= packet.refresh_packets);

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
