module pmap_parser_checker
  import pmap_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pipe_en,
    input pkt_ctrl_t                          in_ctrl,
    input maint_t                             in_maint,
    input phv_t                               in_phv,
    input logic          [PARSER_STATE_W-1:0] in_state,
    input hdr_offset_t                        in_offset,
    input parse_status_e                      in_status,
    input pkt_ctrl_t                          select_extract_ctrl,
    input maint_t                             select_extract_maint,
    input phv_t                               select_extract_phv,
    input logic          [PARSER_STATE_W-1:0] select_extract_state,
    input hdr_offset_t                        select_extract_offset,
    input parse_status_e                      select_extract_status,
    input pkt_ctrl_t                          out_ctrl,
    input maint_t                             out_maint,
    input phv_t                               out_phv,
    input logic          [PARSER_STATE_W-1:0] out_state,
    input hdr_offset_t                        out_offset,
    input parse_status_e                      out_status
);

  logic in_packet;
  logic out_packet;
  logic in_walking;
  logic select_walking;
  logic in_offsets_ok;
  logic out_offsets_ok;
  logic checker_active;

  // rst_n stays an asynchronous input only, so the assertions key off this flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_active <= 1'b0;
    end else begin
      checker_active <= 1'b1;
    end
  end

  assign in_packet = in_ctrl.valid && (in_ctrl.maint_op == MAINT_NONE);
  assign out_packet = out_ctrl.valid && (out_ctrl.maint_op == MAINT_NONE);
  assign in_walking = (in_state != PARSER_STATE_DONE) && (in_status == PARSE_OK);
  assign select_walking = (select_extract_state != PARSER_STATE_DONE) &&
      (select_extract_status == PARSE_OK);

  // a good parse ends its last layer at header_length inside the vector and the frame
  assign in_offsets_ok = offsets_in_range(
      in_ctrl.length_known,
      in_ctrl.frame_length,
      in_offset,
      in_phv.header_length,
      {
        in_phv.ip_valid, in_phv.udp_valid, in_phv.rtp_valid, in_phv.comp_valid
      },
      {
        in_phv.ip_offset, in_phv.udp_offset, in_phv.rtp_offset, in_phv.comp_offset
      }
  );
  assign out_offsets_ok = offsets_in_range(
      out_ctrl.length_known,
      out_ctrl.frame_length,
      out_offset,
      out_phv.header_length,
      {
        out_phv.ip_valid, out_phv.udp_valid, out_phv.rtp_valid, out_phv.comp_valid
      },
      {
        out_phv.ip_offset, out_phv.udp_offset, out_phv.rtp_offset, out_phv.comp_offset
      }
  );

  function automatic logic offsets_in_range(
      input logic length_known, input frame_len_t frame_length, input hdr_offset_t offset,
      input hdr_offset_t header_length, input logic [3:0] layer_valid,
      input hdr_offset_t [3:0] layer_offset);
    logic in_range;
    in_range = (offset == header_length) && (offset <= hdr_offset_t'(HDR_BYTES));
    if (length_known && (frame_len_t'(offset) > frame_length)) begin
      in_range = 1'b0;
    end
    for (int unsigned layer = 0; layer < 4; layer++) begin
      if (layer_valid[layer] && (layer_offset[layer] > offset)) begin
        in_range = 1'b0;
      end
    end
    return in_range;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !checker_active);

  // control and maintenance payload pass both stages untouched
  a_ctrl_select :
  assert property (pipe_en |=> select_extract_ctrl == $past(in_ctrl));
  a_ctrl_out :
  assert property (pipe_en |=> out_ctrl == $past(select_extract_ctrl));
  a_maint_select :
  assert property (pipe_en |=> select_extract_maint == $past(in_maint));
  a_maint_out :
  assert property (pipe_en |=> out_maint == $past(select_extract_maint));

  // a stalled cycle holds every stage
  a_hold :
  assert property (!pipe_en |=> $stable(
      select_extract_ctrl
  ) && $stable(
      select_extract_status
  ) && $stable(
      select_extract_phv
  ) && $stable(
      out_ctrl
  ) && $stable(
      out_status
  ) && $stable(
      out_phv
  ));

  // the first error sticks
  a_status_select :
  assert property (pipe_en && (in_status != PARSE_OK) |=> select_extract_status == $past(
      in_status
  ));
  a_status_out :
  assert property (pipe_en && (select_extract_status != PARSE_OK) |=> out_status == $past(
      select_extract_status
  ));

  // a layer that does not walk leaves the record unchanged
  a_idle_select :
  assert property (pipe_en && !in_walking |=> (select_extract_phv == $past(
      in_phv
  )) && (select_extract_state == $past(
      in_state
  )) && (select_extract_offset == $past(
      in_offset
  )));
  a_idle_out :
  assert property (pipe_en && !select_walking |=> (out_phv == $past(
      select_extract_phv
  )) && (out_state == $past(
      select_extract_state
  )) && (out_offset == $past(
      select_extract_offset
  )));

  // maintenance slots and bubbles never walk
  a_non_packet_in :
  assert property (!in_packet |-> (in_state == PARSER_STATE_DONE) && (in_status == PARSE_OK));
  a_non_packet_out :
  assert property (!out_packet |-> (out_state == PARSER_STATE_DONE) && (out_status == PARSE_OK));

  // offsets within range
  a_offsets_in :
  assert property (in_packet && (in_status == PARSE_OK) |-> in_offsets_ok);
  a_offsets_out :
  assert property (out_packet && (out_status == PARSE_OK) |-> out_offsets_ok);

  // no unknown values on a packet's path
  a_known_valid :
  assert property (!$isunknown(out_ctrl.valid));
  a_known_packet :
  assert property (out_packet |-> !$isunknown(
      {out_ctrl, out_state, out_status, out_offset, out_phv}
  ));

endmodule

bind pmap_parser_layer pmap_parser_checker u_parser_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_en              (pipe_en),
    .in_ctrl              (in_ctrl),
    .in_maint             (in_maint),
    .in_phv               (in_phv),
    .in_state             (in_state),
    .in_offset            (in_offset),
    .in_status            (in_status),
    .select_extract_ctrl  (select_extract_ctrl),
    .select_extract_maint (select_extract_maint),
    .select_extract_phv   (select_extract_phv),
    .select_extract_state (select_extract_state),
    .select_extract_offset(select_extract_offset),
    .select_extract_status(select_extract_status),
    .out_ctrl             (out_ctrl),
    .out_maint            (out_maint),
    .out_phv              (out_phv),
    .out_state            (out_state),
    .out_offset           (out_offset),
    .out_status           (out_status)
);
