module pmap_classifier_checker
  import pmap_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          pipe_en,
    input pkt_ctrl_t     parser_class_ctrl_s12,
    input phv_t          parser_class_phv_s12,
    input maint_t        parser_class_maint_s12,
    input parse_status_e parser_class_status_s12,
    input class_key_t    match_key_s12,
    input pkt_ctrl_t     match_pick_ctrl_s13,
    input phv_t          match_pick_phv_s13,
    input maint_t        match_pick_maint_s13,
    input parse_status_e match_pick_status_s13,
    input class_key_t    match_pick_key_s13,
    input pkt_ctrl_t     pick_decide_ctrl_s14,
    input phv_t          pick_decide_phv_s14,
    input maint_t        pick_decide_maint_s14,
    input parse_status_e pick_decide_status_s14,
    input class_key_t    pick_decide_key_s14,
    input pkt_ctrl_t     class_lookup_ctrl_s15,
    input phv_t          class_lookup_phv_s15,
    input maint_t        class_lookup_maint_s15,
    input class_key_t    class_lookup_key_s15
);

  logic      checker_active;
  logic      decide_packet_s14;
  logic      decide_carrier_pass_s14;
  logic      lookup_packet_s15;
  pkt_ctrl_t decide_kept_s14;
  pkt_ctrl_t lookup_kept_s15;

  // rst_n stays an asynchronous input only, so the assertions key off this flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checker_active <= 1'b0;
    end else begin
      checker_active <= 1'b1;
    end
  end

  assign decide_packet_s14 = pick_decide_ctrl_s14.valid &&
      (pick_decide_ctrl_s14.maint_op == MAINT_NONE);
  assign decide_carrier_pass_s14 = !pick_decide_ctrl_s14.carrier_cfg.enable ||
      (pick_decide_ctrl_s14.carrier_cfg.mode == MODE_PASS) ||
      (pick_decide_ctrl_s14.carrier_cfg.mode == MODE_RESERVED);
  assign lookup_packet_s15 = class_lookup_ctrl_s15.valid &&
      (class_lookup_ctrl_s15.maint_op == MAINT_NONE);

  // the control fields the decision never writes
  always_comb begin
    decide_kept_s14         = pick_decide_ctrl_s14;
    decide_kept_s14.mode    = MODE_PASS;
    decide_kept_s14.profile = '0;
    decide_kept_s14.drop    = 1'b0;
    decide_kept_s14.reason  = REASON_NONE;
    lookup_kept_s15         = class_lookup_ctrl_s15;
    lookup_kept_s15.mode    = MODE_PASS;
    lookup_kept_s15.profile = '0;
    lookup_kept_s15.drop    = 1'b0;
    lookup_kept_s15.reason  = REASON_NONE;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !checker_active);

  // S13 and S14 carry every slot unchanged
  a_pass_s13 :
  assert property (pipe_en |=> (match_pick_ctrl_s13 == $past(
      parser_class_ctrl_s12
  )) && (match_pick_phv_s13 == $past(
      parser_class_phv_s12
  )) && (match_pick_maint_s13 == $past(
      parser_class_maint_s12
  )) && (match_pick_status_s13 == $past(
      parser_class_status_s12
  )) && (match_pick_key_s13 == $past(
      match_key_s12
  )));
  a_pass_s14 :
  assert property (pipe_en |=> (pick_decide_ctrl_s14 == $past(
      match_pick_ctrl_s13
  )) && (pick_decide_phv_s14 == $past(
      match_pick_phv_s13
  )) && (pick_decide_maint_s14 == $past(
      match_pick_maint_s13
  )) && (pick_decide_status_s14 == $past(
      match_pick_status_s13
  )) && (pick_decide_key_s14 == $past(
      match_pick_key_s13
  )));
  a_pass_s15 :
  assert property (pipe_en |=> (class_lookup_phv_s15 == $past(
      pick_decide_phv_s14
  )) && (class_lookup_maint_s15 == $past(
      pick_decide_maint_s14
  )) && (class_lookup_key_s15 == $past(
      pick_decide_key_s14
  )));

  // a maintenance slot or bubble leaves unchanged
  a_non_packet :
  assert property (pipe_en && !decide_packet_s14 |=> class_lookup_ctrl_s15 == $past(
      pick_decide_ctrl_s14
  ));

  // a packet gains mode, profile, drop and reason only
  a_packet_fields :
  assert property (pipe_en && decide_packet_s14 |=> lookup_kept_s15 == $past(decide_kept_s14));

  // a stalled cycle holds the output
  a_hold :
  assert property (!pipe_en |=> $stable(class_lookup_ctrl_s15) && $stable(class_lookup_key_s15));

  // decision order
  a_carrier_pass :
  assert property (pipe_en && decide_packet_s14 && decide_carrier_pass_s14 |=>
      !class_lookup_ctrl_s15.drop && (class_lookup_ctrl_s15.mode == MODE_PASS) &&
      (class_lookup_ctrl_s15.reason == REASON_PASS_CONFIG));
  a_parse_drop :
  assert property (pipe_en && decide_packet_s14 && !decide_carrier_pass_s14 &&
      (pick_decide_status_s14 != PARSE_OK) |=> class_lookup_ctrl_s15.drop);
  a_drop_reason :
  assert property (lookup_packet_s15 && class_lookup_ctrl_s15.drop |->
      (class_lookup_ctrl_s15.reason == REASON_DROP_PARSE) ||
      (class_lookup_ctrl_s15.reason == REASON_DROP_TRUNC));
  a_pass_reason :
  assert property (lookup_packet_s15 && !class_lookup_ctrl_s15.drop |->
      (class_lookup_ctrl_s15.reason ==
       ((class_lookup_ctrl_s15.mode == MODE_PASS) ? REASON_PASS_CONFIG : REASON_NONE)));

  a_no_reserved_mode :
  assert property (lookup_packet_s15 |-> class_lookup_ctrl_s15.mode != MODE_RESERVED);

  // no unknown values on a packet's path
  a_known_valid :
  assert property (!$isunknown(class_lookup_ctrl_s15.valid));
  a_known_packet :
  assert property (lookup_packet_s15 |-> !$isunknown(
      {class_lookup_ctrl_s15, class_lookup_key_s15}
  ));

endmodule

bind pmap_classifier pmap_classifier_checker u_classifier_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_en                (pipe_en),
    .parser_class_ctrl_s12  (parser_class_ctrl_s12),
    .parser_class_phv_s12   (parser_class_phv_s12),
    .parser_class_maint_s12 (parser_class_maint_s12),
    .parser_class_status_s12(parser_class_status_s12),
    .match_key_s12          (match_key_s12),
    .match_pick_ctrl_s13    (match_pick_ctrl_s13),
    .match_pick_phv_s13     (match_pick_phv_s13),
    .match_pick_maint_s13   (match_pick_maint_s13),
    .match_pick_status_s13  (match_pick_status_s13),
    .match_pick_key_s13     (match_pick_key_s13),
    .pick_decide_ctrl_s14   (pick_decide_ctrl_s14),
    .pick_decide_phv_s14    (pick_decide_phv_s14),
    .pick_decide_maint_s14  (pick_decide_maint_s14),
    .pick_decide_status_s14 (pick_decide_status_s14),
    .pick_decide_key_s14    (pick_decide_key_s14),
    .class_lookup_ctrl_s15  (class_lookup_ctrl_s15),
    .class_lookup_phv_s15   (class_lookup_phv_s15),
    .class_lookup_maint_s15 (class_lookup_maint_s15),
    .class_lookup_key_s15   (class_lookup_key_s15)
);
