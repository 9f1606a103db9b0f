module pmap_ingress_checker
  import pmap_pkg::*;
#(
    parameter int unsigned WINDOW_COUNT_W = 2,
    parameter int unsigned CREDIT_W = 3,
    parameter int unsigned LONG_RESERVE_BEATS = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 pipe_en,
    input logic                                                 init_done,
    input logic          [       PORTS-1:0]                     s_axis_tvalid,
    input logic          [       PORTS-1:0]                     s_axis_tready,
    input logic          [       PORTS-1:0][        DATA_W-1:0] s_axis_tdata,
    input logic          [       PORTS-1:0][        KEEP_W-1:0] s_axis_tkeep,
    input logic          [       PORTS-1:0]                     s_axis_tlast,
    input axis_user_in_t [       PORTS-1:0]                     s_axis_tuser,
    input logic                                                 ctrl_ingress_maint_valid,
    input logic                                                 ingress_ctrl_maint_ready,
    input maint_t                                               ctrl_ingress_maint,
    input logic                                                 timebase_ingress_maint_valid,
    input logic                                                 ingress_timebase_maint_ready,
    input maint_t                                               timebase_ingress_maint,
    input logic                                                 feedback_ingress_valid,
    input fb_element_t                                          feedback_ingress_element,
    input logic                                                 ingress_feedback_ready,
    input pkt_ctrl_t                                            ingress_parser_ctrl_s0,
    input maint_t                                               ingress_parser_maint_s0,
    input logic                                                 ingress_hdrbuf_wr_en,
    input logic                                                 ingress_ctrl_admit_valid,
    input logic          [       PORTS-1:0]                     ingress_pbuf_wr_en,
    input pbuf_addr_t    [       PORTS-1:0]                     ingress_pbuf_wr_addr,
    input pbuf_addr_t    [       PORTS-1:0]                     realigner_ingress_pbuf_rd_ptr,
    input logic          [SLOT_FRAME_W-1:0]                     slot_q,
    input logic                                                 slot_maint,
    input logic                                                 slot_owner,
    input logic                                                 slot_packet_q,
    input logic                                                 element_wait_q,
    input logic                                                 take_element,
    input logic          [       PORTS-1:0]                     offer,
    input logic          [       PORTS-1:0]                     admit,
    input logic                                                 take_ctrl,
    input logic                                                 take_timebase,
    input logic          [       PORTS-1:0][WINDOW_COUNT_W-1:0] window_count_q,
    input logic          [       PORTS-1:0]                     window_last_q,
    input logic          [       PORTS-1:0]                     stream_q,
    input logic          [       PORTS-1:0][      CREDIT_W-1:0] credit_q,
    input tag_t                                                 tag_q
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  logic maint_slot_expected;
  logic feedback_slot;
  logic element_handshake;
  logic s0_element;

  assign maint_slot_expected = (32'(slot_q) == MAINT_SLOT_EVEN) || (32'(slot_q) == MAINT_SLOT_ODD);
  assign feedback_slot = (32'(slot_q) == FB_SLOT_EVEN) || (32'(slot_q) == FB_SLOT_ODD);
  assign element_handshake = feedback_ingress_valid && ingress_feedback_ready;
  assign s0_element = ingress_parser_ctrl_s0.valid &&
      (ingress_parser_ctrl_s0.maint_op == MAINT_FEEDBACK);

  // A simulation starts from random flop values, and a reset already low at time
  // zero gives the flops no edge, so the reset checks start at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // no transfer in reset or in the first cycle after it
  tready_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |-> s_axis_tready == '0)
  else $error("pmap_ingress: tready high in reset");

  tready_low_after_reset :
  assert property (disable iff (1'b0) clocked_q && $rose(rst_n) |-> s_axis_tready == '0)
  else $error("pmap_ingress: tready high in the first cycle after reset");

  maint_ready_low_in_reset :
  assert property (disable iff (1'b0)
                   clocked_q && !rst_n |-> !ingress_ctrl_maint_ready && !ingress_timebase_maint_ready)
  else $error("pmap_ingress: maintenance ready high in reset");

  feedback_ready_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |-> !ingress_feedback_ready)
  else $error("pmap_ingress: feedback ready high in reset");

  feedback_ready_low_after_reset :
  assert property (disable iff (1'b0) clocked_q && $rose(rst_n) |-> !ingress_feedback_ready)
  else $error("pmap_ingress: feedback ready high in the first cycle after reset");
  /* verilator lint_on SYNCASYNCNET */

  // hold-off
  tready_frozen :
  assert property (!pipe_en || !init_done |-> s_axis_tready == '0)
  else $error("pmap_ingress: tready high while frozen or before init_done");

  maint_ready_frozen :
  assert property (!pipe_en || !init_done |-> !ingress_ctrl_maint_ready && !ingress_timebase_maint_ready)
  else $error("pmap_ingress: maintenance ready while frozen or before init_done");

  feedback_ready_frozen :
  assert property (!pipe_en || !init_done |-> !ingress_feedback_ready)
  else $error("pmap_ingress: feedback ready while frozen or before init_done");

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    // upstream axi4-stream master rules
    input_valid_held :
    assert property (s_axis_tvalid[port] && !s_axis_tready[port] |=> s_axis_tvalid[port])
    else $error("pmap_ingress: s%0d tvalid dropped without a handshake", port);

    input_payload_stable :
    assert property (s_axis_tvalid[port] && !s_axis_tready[port] |=> $stable(
        s_axis_tdata[port]
    ) && $stable(
        s_axis_tkeep[port]
    ) && $stable(
        s_axis_tlast[port]
    ) && $stable(
        s_axis_tuser[port]
    ))
    else $error("pmap_ingress: s%0d payload changed before the handshake", port);

    input_keep_contiguous :
    assert property (s_axis_tvalid[port]
                     |-> s_axis_tkeep[port][0]
                     && ((s_axis_tkeep[port] & (s_axis_tkeep[port] + 1'b1)) == '0))
    else $error("pmap_ingress: s%0d tkeep not contiguous from byte 0", port);

    input_keep_full :
    assert property (s_axis_tvalid[port] && !s_axis_tlast[port] |-> &s_axis_tkeep[port])
    else $error("pmap_ingress: s%0d partial beat before the last", port);

    // payload buffer occupancy
    pbuf_write_enabled :
    assert property (ingress_pbuf_wr_en[port] |-> pipe_en)
    else $error("pmap_ingress: payload buffer %0d written in a frozen cycle", port);

    pbuf_no_overflow :
    assert property (ingress_pbuf_wr_en[port]
                     |-> (ingress_pbuf_wr_addr[port] + 1'b1) != realigner_ingress_pbuf_rd_ptr[port])
    else $error("pmap_ingress: payload buffer %0d overflow", port);

    // $past in a continuous assignment is sampled on no clock, so the
    // previous level and pointer are kept in checker flops instead
    pbuf_addr_t pbuf_level;
    pbuf_addr_t pbuf_level_q;
    pbuf_addr_t pbuf_rd_ptr_q;
    logic       pbuf_history_q;

    assign pbuf_level = ingress_pbuf_wr_addr[port] - realigner_ingress_pbuf_rd_ptr[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pbuf_history_q <= 1'b0;
      end else begin
        pbuf_history_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      pbuf_level_q  <= pbuf_level;
      pbuf_rd_ptr_q <= realigner_ingress_pbuf_rd_ptr[port];
    end

    pbuf_no_underflow :
    assert property (pbuf_history_q
                     |-> pbuf_addr_t'(realigner_ingress_pbuf_rd_ptr[port] - pbuf_rd_ptr_q)
                         <= pbuf_level_q)
    else $error("pmap_ingress: payload buffer %0d read pointer passed the write pointer", port);

    // window and credit
    window_bound :
    assert property (32'(window_count_q[port]) <= WINDOW_BEATS)
    else $error("pmap_ingress: window %0d holds %0d beats", port, window_count_q[port]);

    window_empty_while_streaming :
    assert property (stream_q[port] |-> (window_count_q[port] == '0) && !window_last_q[port])
    else $error("pmap_ingress: window %0d filled before the packet ahead ended", port);

    credit_bound :
    assert property (32'(credit_q[port]) <= LONG_RESERVE_BEATS)
    else $error("pmap_ingress: credit %0d at %0d", port, credit_q[port]);

    admit_needs_credit :
    assert property (admit[port] |-> (credit_q[port] == '0) && offer[port])
    else $error("pmap_ingress: port %0d admitted before its reservation ran out", port);

    offer_needs_window :
    assert property (offer[port]
                     |-> window_last_q[port] || (32'(window_count_q[port]) == WINDOW_BEATS))
    else $error("pmap_ingress: port %0d offered an incomplete window", port);
  end

  // slot frame
  maint_slot_position :
  assert property (slot_maint == maint_slot_expected)
  else $error("pmap_ingress: maintenance slot at count %0d", slot_q);

  slot_advances :
  assert property (pipe_en |=> slot_q == $past(slot_q) + 1'b1)
  else $error("pmap_ingress: slot frame did not advance");

  slot_frozen :
  assert property (!pipe_en |=> $stable(slot_q))
  else $error("pmap_ingress: slot frame moved in a frozen cycle");

  one_header :
  assert property ($onehot0({admit, take_ctrl, take_timebase, take_element}))
  else $error("pmap_ingress: more than one entry for one slot");

  no_packet_in_maint_slot :
  assert property (slot_maint |-> admit == '0)
  else $error("pmap_ingress: packet admitted in a maintenance slot");

  maint_only_in_maint_slot :
  assert property (take_ctrl || take_timebase |-> slot_maint)
  else $error("pmap_ingress: maintenance operation outside a maintenance slot");

  packet_slot_state :
  assert property (slot_packet_q == (!maint_slot_expected && !(feedback_slot && element_wait_q)))
  else $error("pmap_ingress: packet slot flag wrong at count %0d", slot_q);

  owner_wins :
  assert property (!slot_maint && !feedback_slot && offer[slot_owner] |-> admit[slot_owner])
  else $error("pmap_ingress: owner %0d lost its own slot", slot_owner);

  owner_wins_idle_feedback_slot :
  assert property (feedback_slot && !element_wait_q && offer[slot_owner] |-> admit[slot_owner])
  else $error("pmap_ingress: owner %0d lost a feedback slot with no element waiting", slot_owner);

  no_packet_for_waiting_element :
  assert property (feedback_slot && element_wait_q |-> admit == '0)
  else $error("pmap_ingress: packet admitted in a feedback slot claimed by an element");

  lend_only_unused :
  assert property (admit[!slot_owner] |-> !offer[slot_owner] && !slot_maint)
  else $error("pmap_ingress: slot of port %0d lent while it had a header", slot_owner);

  slot_not_wasted :
  assert property (slot_packet_q && (offer != '0) |-> admit != '0)
  else $error("pmap_ingress: slot left empty with a header offered");

  // feedback elements
  element_input_held :
  assert property (feedback_ingress_valid && !ingress_feedback_ready
                   |=> feedback_ingress_valid && $stable(
      feedback_ingress_element
  ))
  else $error("pmap_ingress: feedback element dropped or changed before ready");

  element_wait_valid :
  assert property (element_wait_q |-> feedback_ingress_valid)
  else $error("pmap_ingress: element counted as waiting with no element offered");

  element_take_handshake :
  assert property (take_element == element_handshake)
  else $error("pmap_ingress: element taken without its handshake");

  element_slot_rule :
  assert property (ingress_feedback_ready
                   |-> !slot_maint && (admit == '0) && (feedback_slot || (offer == '0)))
  else $error("pmap_ingress: element taken in slot %0d", slot_q);

  // an element that has waited a cycle must go in the next free or feedback slot
  logic                               element_waited_q;
  fb_element_t                        element_taken_q;
  logic        [CTX_KEY_WORDS*32-1:0] element_key;

  assign element_key = {{(CTX_KEY_WORDS * 32 - FB_W) {1'b0}}, element_taken_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_waited_q <= 1'b0;
    end else begin
      element_waited_q <= feedback_ingress_valid && !ingress_feedback_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (element_handshake) begin
      element_taken_q <= feedback_ingress_element;
    end
  end

  element_takes_feedback_slot :
  assert property (pipe_en && init_done && element_waited_q && feedback_slot
                   |-> ingress_feedback_ready)
  else $error("pmap_ingress: feedback slot %0d not given to a waiting element", slot_q);

  element_takes_free_slot :
  assert property (pipe_en && init_done && element_waited_q && !slot_maint && (offer == '0)
                   |-> ingress_feedback_ready)
  else $error("pmap_ingress: free slot %0d not given to a waiting element", slot_q);

  // maintenance requests
  ctrl_request_held :
  assert property (ctrl_ingress_maint_valid && !ingress_ctrl_maint_ready
                   |=> ctrl_ingress_maint_valid && $stable(
      ctrl_ingress_maint
  ))
  else $error("pmap_ingress: control maintenance request dropped or changed before ready");

  timebase_request_held :
  assert property (timebase_ingress_maint_valid && !ingress_timebase_maint_ready
                   |=> timebase_ingress_maint_valid && $stable(
      timebase_ingress_maint
  ))
  else $error("pmap_ingress: time base maintenance request dropped or changed before ready");

  ctrl_op_named :
  assert property (take_ctrl |-> ctrl_ingress_maint.op != MAINT_NONE)
  else $error("pmap_ingress: control maintenance request without an operation");

  timebase_op_named :
  assert property (take_timebase |-> timebase_ingress_maint.op != MAINT_NONE)
  else $error("pmap_ingress: time base maintenance request without an operation");

  maint_alternates :
  assert property (ctrl_ingress_maint_valid && timebase_ingress_maint_valid && slot_maint
                   && pipe_en && init_done |-> take_ctrl || take_timebase)
  else $error("pmap_ingress: maintenance slot unused with requests waiting");

  // s0 register
  s0_packet_follows_admit :
  assert property (pipe_en
                   |=> (ingress_parser_ctrl_s0.valid
                        && (ingress_parser_ctrl_s0.maint_op == MAINT_NONE)) == $past(
      admit != '0
  ))
  else $error("pmap_ingress: s0 packet does not follow the admission");

  s0_maint_follows_take :
  assert property (pipe_en
                   |=> (ingress_parser_ctrl_s0.valid
                        && (ingress_parser_ctrl_s0.maint_op != MAINT_NONE)
                        && (ingress_parser_ctrl_s0.maint_op != MAINT_FEEDBACK))
                   == $past(
      take_ctrl || take_timebase
  ))
  else $error("pmap_ingress: s0 maintenance entry does not follow the slot");

  s0_element_follows_handshake :
  assert property (pipe_en |=> s0_element == $past(element_handshake))
  else $error("pmap_ingress: s0 feedback entry does not follow the element handshake");

  s0_element_payload :
  assert property (s0_element
                   |-> (ingress_parser_maint_s0.op == MAINT_FEEDBACK)
                   && (ingress_parser_maint_s0.ctx_id == element_taken_q.cid)
                   && (ingress_parser_maint_s0.key == element_key))
  else $error("pmap_ingress: s0 feedback operation differs from the element taken");

  element_no_packet_side_effects :
  assert property (s0_element |-> !ingress_hdrbuf_wr_en && !ingress_ctrl_admit_valid)
  else $error("pmap_ingress: feedback element wrote the header buffer or counted as a packet");

  s0_frozen :
  assert property (!pipe_en |=> $stable(ingress_parser_ctrl_s0))
  else $error("pmap_ingress: s0 register moved in a frozen cycle");

  tag_counts_entries :
  assert property (pipe_en && ((admit != '0) || take_ctrl || take_timebase || take_element)
                   |=> tag_q == $past(
      tag_q
  ) + 1'b1)
  else $error("pmap_ingress: tag did not advance with an entry");

  lend_cover :
  cover property (admit[!slot_owner]);

  conflict_cover :
  cover property (!slot_maint && (offer == '1));

  element_feedback_slot_cover :
  cover property (take_element && feedback_slot && (offer[slot_owner]));

  element_free_slot_cover :
  cover property (take_element && !feedback_slot);

endmodule

bind pmap_ingress pmap_ingress_checker #(
    .WINDOW_COUNT_W    (WINDOW_COUNT_W),
    .CREDIT_W          (CREDIT_W),
    .LONG_RESERVE_BEATS(LONG_RESERVE_BEATS)
) u_pmap_ingress_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .pipe_en                      (pipe_en),
    .init_done                    (init_done),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tready                (s_axis_tready),
    .s_axis_tdata                 (s_axis_tdata),
    .s_axis_tkeep                 (s_axis_tkeep),
    .s_axis_tlast                 (s_axis_tlast),
    .s_axis_tuser                 (s_axis_tuser),
    .ctrl_ingress_maint_valid     (ctrl_ingress_maint_valid),
    .ingress_ctrl_maint_ready     (ingress_ctrl_maint_ready),
    .ctrl_ingress_maint           (ctrl_ingress_maint),
    .timebase_ingress_maint_valid (timebase_ingress_maint_valid),
    .ingress_timebase_maint_ready (ingress_timebase_maint_ready),
    .timebase_ingress_maint       (timebase_ingress_maint),
    .feedback_ingress_valid       (feedback_ingress_valid),
    .feedback_ingress_element     (feedback_ingress_element),
    .ingress_feedback_ready       (ingress_feedback_ready),
    .ingress_parser_ctrl_s0       (ingress_parser_ctrl_s0),
    .ingress_parser_maint_s0      (ingress_parser_maint_s0),
    .ingress_hdrbuf_wr_en         (ingress_hdrbuf_wr_en),
    .ingress_ctrl_admit_valid     (ingress_ctrl_admit_valid),
    .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
    .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
    .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
    .slot_q                       (slot_q),
    .slot_maint                   (slot_maint),
    .slot_owner                   (slot_owner),
    .slot_packet_q                (slot_packet_q),
    .element_wait_q               (element_wait_q),
    .take_element                 (take_element),
    .offer                        (offer),
    .admit                        (admit),
    .take_ctrl                    (take_ctrl),
    .take_timebase                (take_timebase),
    .window_count_q               (window_count_q),
    .window_last_q                (window_last_q),
    .stream_q                     (stream_q),
    .credit_q                     (credit_q),
    .tag_q                        (tag_q)
);
