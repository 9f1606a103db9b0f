module pmap_ingress_formal_checker
  import pmap_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     pipe_en,
    input logic                                     init_done,
    input logic           [PORTS-1:0]               s_axis_tvalid,
    input logic           [PORTS-1:0]               s_axis_tready,
    input logic           [PORTS-1:0][  KEEP_W-1:0] s_axis_tkeep,
    input logic           [PORTS-1:0]               s_axis_tlast,
    input axis_user_in_t  [PORTS-1:0]               s_axis_tuser,
    input logic                                     ctrl_ingress_bank,
    input carrier_entry_t [      1:0][CARRIERS-1:0] ctrl_ingress_carrier_table,
    input logic                                     ctrl_ingress_maint_valid,
    input logic                                     ingress_ctrl_maint_ready,
    input maint_op_e                                ctrl_ingress_maint_op,
    input logic                                     timebase_ingress_maint_valid,
    input logic                                     ingress_timebase_maint_ready,
    input maint_op_e                                timebase_ingress_maint_op,
    input logic                                     feedback_ingress_valid,
    input ctx_id_t                                  feedback_ingress_cid,
    input logic                                     ingress_feedback_ready,
    // only the admission fields of the s0 record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_ctrl_t                                ingress_parser_ctrl_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input maint_op_e                                ingress_parser_maint_op_s0,
    input ctx_id_t                                  ingress_parser_maint_ctx_id_s0,
    input logic                                     ingress_hdrbuf_wr_en,
    input logic                                     ingress_ctrl_admit_valid,
    input logic           [PORTS-1:0]               ingress_pbuf_wr_en,
    input pbuf_addr_t     [PORTS-1:0]               ingress_pbuf_wr_addr,
    input pbuf_addr_t     [PORTS-1:0]               realigner_ingress_pbuf_rd_ptr
);

  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_BEATS + 1);
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned LONG_RESERVE_BEATS = WINDOW_BEATS + 1;
  localparam int unsigned WINDOW_LENGTH_W = $clog2(WINDOW_BYTES + 1);
  localparam int unsigned GROWTH_W = 7;
  localparam int unsigned BYTE_COUNT_W = $clog2(BEAT_BYTES + 1);

  typedef logic [WINDOW_COUNT_W-1:0] window_count_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [WINDOW_LENGTH_W-1:0] window_length_t;
  typedef logic [WINDOW_LENGTH_W:0] reserve_bytes_t;
  typedef logic [GROWTH_W-1:0] growth_t;
  typedef logic [BYTE_COUNT_W-1:0] byte_count_t;

  function automatic byte_count_t keep_bytes(input logic [KEEP_W-1:0] keep);
    byte_count_t count;
    count = '0;
    for (int unsigned byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      count += byte_count_t'(keep[byte_index]);
    end
    return count;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // reference model of the slot frame, the header windows and the credits
  logic           [SLOT_FRAME_W-1:0]                frame_q;
  tag_t                                             tag_q;
  logic                                             running_q;
  logic                                             maint_last_known_q;
  logic                                             maint_last_timebase_q;
  window_count_t  [       PORTS-1:0]                window_count_q;
  logic           [       PORTS-1:0]                window_last_q;
  logic           [       PORTS-1:0]                stream_q;
  credit_t        [       PORTS-1:0]                credit_q;
  pbuf_addr_t     [       PORTS-1:0]                write_ptr_q;
  window_length_t [       PORTS-1:0]                window_length_q;
  logic           [       PORTS-1:0][CARRIER_W-1:0] window_carrier_q;

  logic                                             open;
  logic                                             maint_slot;
  logic                                             feedback_slot;
  logic                                             packet_slot;
  logic                                             element_waiting_q;
  logic                                             take_element;
  logic                                             owner;
  window_length_t [       PORTS-1:0]                beat_length;
  growth_t        [       PORTS-1:0]                table_growth;
  growth_t        [       PORTS-1:0]                growth;
  reserve_bytes_t [       PORTS-1:0]                reserve_bytes;
  credit_t        [       PORTS-1:0]                reserve;
  logic           [       PORTS-1:0]                offer;
  logic           [       PORTS-1:0]                admit;
  logic           [       PORTS-1:0]                ready;
  logic           [       PORTS-1:0]                accept;
  logic           [       PORTS-1:0]                later_beat;
  logic           [       PORTS-1:0]                window_beat;
  logic                                             maint_either;
  logic                                             take_ctrl;
  logic                                             take_timebase;
  logic                                             admit_any;
  logic                                             admit_port;

  assign open = pipe_en && init_done;
  assign maint_slot = (frame_q == SLOT_FRAME_W'(MAINT_SLOT_EVEN)) ||
      (frame_q == SLOT_FRAME_W'(MAINT_SLOT_ODD));
  assign feedback_slot = (frame_q == SLOT_FRAME_W'(FB_SLOT_EVEN)) ||
      (frame_q == SLOT_FRAME_W'(FB_SLOT_ODD));
  assign packet_slot = !maint_slot && !(feedback_slot && element_waiting_q);
  assign owner = frame_q[0];

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      beat_length[port] = window_length_t'(keep_bytes(s_axis_tkeep[port]));
      table_growth[port] =
          ctrl_ingress_carrier_table[ctrl_ingress_bank][window_carrier_q[port]].growth_bytes;
      growth[port] = (table_growth[port] > growth_t'(MAX_GROWTH_BYTES)) ?
          growth_t'(MAX_GROWTH_BYTES) : table_growth[port];
      reserve_bytes[port] = reserve_bytes_t'(window_length_q[port]) +
          reserve_bytes_t'(growth[port]);
      reserve[port] = window_last_q[port] ?
          credit_t'((reserve_bytes[port] + reserve_bytes_t'(BEAT_BYTES - 1)) /
          reserve_bytes_t'(BEAT_BYTES)) : credit_t'(LONG_RESERVE_BEATS);
      offer[port] = open && (credit_q[port] == '0) && (window_last_q[port] ||
          (window_count_q[port] == window_count_t'(WINDOW_BEATS)));
    end

    admit = '0;
    if (packet_slot) begin
      if (offer[owner]) begin
        admit[owner] = 1'b1;
      end else if (offer[!owner]) begin
        admit[!owner] = 1'b1;
      end
    end
    admit_any = admit != '0;
    admit_port = admit[1];
    take_element = open && running_q && element_waiting_q && !maint_slot && !admit_any;

    for (int unsigned port = 0; port < PORTS; port++) begin
      ready[port] = open &&
          ((write_ptr_q[port] + 1'b1) != realigner_ingress_pbuf_rd_ptr[port]) &&
          (stream_q[port] || (!window_last_q[port] &&
          (window_count_q[port] != window_count_t'(WINDOW_BEATS))) || admit[port]);
      accept[port] = s_axis_tvalid[port] && ready[port];
      later_beat[port] = accept[port] && (stream_q[port] || (admit[port] && !window_last_q[port]));
      window_beat[port] = accept[port] && !later_beat[port];
    end

    // Both requests waiting before any has been taken may go either way. The
    // unit's choice is read from its ready outputs and fixes the alternation.
    maint_either = open && maint_slot && ctrl_ingress_maint_valid &&
        timebase_ingress_maint_valid && !maint_last_known_q;
    take_ctrl = open && maint_slot && ctrl_ingress_maint_valid &&
        (!timebase_ingress_maint_valid ||
        (maint_last_known_q ? maint_last_timebase_q : ingress_ctrl_maint_ready));
    take_timebase = open && maint_slot && timebase_ingress_maint_valid &&
        (!ctrl_ingress_maint_valid ||
        (maint_last_known_q ? !maint_last_timebase_q : ingress_timebase_maint_ready));
  end

  // model state, moved in enabled cycles only
  logic                   expect_packet_q;
  logic                   expect_port_q;
  logic                   expect_known_q;
  frame_len_t             expect_length_q;
  logic       [      2:0] expect_reserved_q;
  growth_t                expect_growth_q;
  logic                   expect_maint_q;
  maint_op_e              expect_op_q;
  logic                   expect_element_q;
  ctx_id_t                expect_cid_q;
  tag_t                   expect_tag_q;
  logic                   owner_offered_q;
  logic                   slot_owner_q;
  logic                   slot_maint_q;
  credit_t    [PORTS-1:0] admitted_credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // an element offered since the last cycle and not taken is waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_waiting_q <= 1'b0;
    end else begin
      element_waiting_q <= feedback_ingress_valid && !take_element;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q               <= '0;
      tag_q                 <= '0;
      maint_last_known_q    <= 1'b0;
      maint_last_timebase_q <= 1'b0;
      window_count_q        <= '0;
      window_last_q         <= '0;
      stream_q              <= '0;
      credit_q              <= '0;
      write_ptr_q           <= '0;
      window_length_q       <= '0;
      window_carrier_q      <= '0;
      expect_packet_q       <= 1'b0;
      expect_port_q         <= 1'b0;
      expect_known_q        <= 1'b0;
      expect_length_q       <= '0;
      expect_reserved_q     <= '0;
      expect_growth_q       <= '0;
      expect_maint_q        <= 1'b0;
      expect_op_q           <= MAINT_NONE;
      expect_element_q      <= 1'b0;
      expect_cid_q          <= '0;
      expect_tag_q          <= '0;
      owner_offered_q       <= 1'b0;
      slot_owner_q          <= 1'b0;
      slot_maint_q          <= 1'b0;
      admitted_credit_q     <= '0;
    end else if (pipe_en) begin
      frame_q <= frame_q + 1'b1;

      // s0 record expected from this slot
      expect_packet_q <= admit_any;
      expect_port_q <= admit_port;
      expect_known_q <= window_last_q[admit_port];
      expect_length_q <= window_last_q[admit_port] ? frame_len_t'(window_length_q[admit_port]) : '0;
      expect_reserved_q <= window_last_q[admit_port] ? 3'(reserve[admit_port]) : '0;
      expect_growth_q <= growth[admit_port];
      expect_maint_q <= take_ctrl || take_timebase || take_element;
      expect_op_q <= take_ctrl ? ctrl_ingress_maint_op :
          take_timebase ? timebase_ingress_maint_op : take_element ? MAINT_FEEDBACK : MAINT_NONE;
      expect_element_q <= take_element;
      expect_cid_q <= feedback_ingress_cid;
      expect_tag_q <= tag_q;
      owner_offered_q <= offer[owner] && packet_slot;
      slot_owner_q <= owner;
      slot_maint_q <= maint_slot;
      admitted_credit_q <= credit_q;

      if (admit_any || take_ctrl || take_timebase || take_element) begin
        tag_q <= tag_q + 1'b1;
      end
      if (take_ctrl || take_timebase) begin
        maint_last_known_q <= 1'b1;
        maint_last_timebase_q <= take_timebase;
      end

      for (int unsigned port = 0; port < PORTS; port++) begin
        if (accept[port]) begin
          write_ptr_q[port] <= write_ptr_q[port] + 1'b1;
        end

        if (admit[port]) begin
          window_count_q[port] <= window_count_t'(window_beat[port]);
          window_last_q[port] <= window_beat[port] && s_axis_tlast[port];
          stream_q[port] <= !window_last_q[port] && !(later_beat[port] && s_axis_tlast[port]);
          window_length_q[port] <= window_beat[port] ? beat_length[port] : '0;
          if (window_beat[port]) begin
            window_carrier_q[port] <= s_axis_tuser[port].carrier;
          end
          credit_q[port] <= reserve[port] - 1'b1 + credit_t'(later_beat[port]);
        end else begin
          if (window_beat[port]) begin
            window_count_q[port]  <= window_count_q[port] + 1'b1;
            window_last_q[port]   <= s_axis_tlast[port];
            window_length_q[port] <= window_length_q[port] + beat_length[port];
            if (window_count_q[port] == '0) begin
              window_carrier_q[port] <= s_axis_tuser[port].carrier;
            end
          end
          if (later_beat[port] && s_axis_tlast[port]) begin
            stream_q[port] <= 1'b0;
          end
          if (!later_beat[port] && (credit_q[port] != '0)) begin
            credit_q[port] <= credit_q[port] - 1'b1;
          end
        end
      end
    end
  end

  // the s0 record
  logic s0_packet;
  logic s0_maint;

  assign s0_packet = ingress_parser_ctrl_s0.valid && (ingress_parser_ctrl_s0.maint_op == MAINT_NONE);
  assign s0_maint = ingress_parser_ctrl_s0.valid && (ingress_parser_ctrl_s0.maint_op != MAINT_NONE);

  // the clear cannot finish in the first cycle after reset
  init_after_first_cycle :
  assert property (!running_q |-> !init_done)
  else $error("pmap_ingress: init_done high in the first cycle after reset");

  // beat acceptance and the payload buffer write
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    tready_rule :
    assert property (s_axis_tready[port] == ready[port])
    else
      $error("pmap_ingress: s%0d tready %0d, expected %0d", port, s_axis_tready[port], ready[port]);

    pbuf_write_rule :
    assert property (ingress_pbuf_wr_en[port] == accept[port])
    else $error("pmap_ingress: payload buffer %0d write differs from the accepted beat", port);

    pbuf_write_address :
    assert property (accept[port] |-> ingress_pbuf_wr_addr[port] == write_ptr_q[port])
    else
      $error(
          "pmap_ingress: payload buffer %0d written at %0d, expected %0d",
          port,
          ingress_pbuf_wr_addr[port],
          write_ptr_q[port]
      );
  end

  // maintenance slots at counts 30 and 63 only
  maint_ready_in_slot :
  assert property (ingress_ctrl_maint_ready || ingress_timebase_maint_ready |-> open && maint_slot)
  else $error("pmap_ingress: maintenance ready at frame count %0d", frame_q);

  maint_either_one :
  assert property (maint_either |-> ingress_ctrl_maint_ready != ingress_timebase_maint_ready)
  else $error("pmap_ingress: both or neither maintenance request taken in one slot");

  maint_take_ctrl :
  assert property (take_ctrl == (ctrl_ingress_maint_valid && ingress_ctrl_maint_ready))
  else $error("pmap_ingress: control maintenance take differs from the slot frame");

  maint_take_timebase :
  assert property (take_timebase == (timebase_ingress_maint_valid && ingress_timebase_maint_ready))
  else $error("pmap_ingress: time base maintenance take differs from the slot frame");

  s0_maint_follows :
  assert property (s0_maint == expect_maint_q)
  else $error("pmap_ingress: s0 maintenance entry %0d, expected %0d", s0_maint, expect_maint_q);

  s0_maint_op :
  assert property (expect_maint_q |->
                   (ingress_parser_ctrl_s0.maint_op == expect_op_q) &&
                   (ingress_parser_maint_op_s0 == expect_op_q))
  else $error("pmap_ingress: s0 maintenance operation differs from the one taken");

  // elements in feedback slots and in slots no port claims
  element_ready_rule :
  assert property (ingress_feedback_ready == take_element)
  else
    $error("pmap_ingress: feedback ready %0d, expected %0d", ingress_feedback_ready, take_element);

  element_not_in_maint_slot :
  assert property (ingress_feedback_ready |-> !maint_slot && (feedback_slot || (offer == '0)))
  else $error("pmap_ingress: element taken at frame count %0d", frame_q);

  s0_element_fields :
  assert property (expect_element_q |->
                   (ingress_parser_maint_ctx_id_s0 == expect_cid_q) &&
                   !ingress_hdrbuf_wr_en && !ingress_ctrl_admit_valid)
  else $error("pmap_ingress: s0 feedback operation differs from the element taken");

  maint_slot_not_lent :
  assert property (slot_maint_q |-> !s0_packet)
  else $error("pmap_ingress: packet admitted in a maintenance slot");

  // the owner wins its offered slot
  owner_wins_slot :
  assert property (owner_offered_q |-> s0_packet && (ingress_parser_ctrl_s0.port == slot_owner_q))
  else $error("pmap_ingress: owner %0d lost its offered slot", slot_owner_q);

  // the header admitted follows the model, credit run out included
  s0_packet_follows :
  assert property (s0_packet == expect_packet_q)
  else $error("pmap_ingress: s0 packet %0d, expected %0d", s0_packet, expect_packet_q);

  admit_after_credit :
  assert property (s0_packet |-> admitted_credit_q[ingress_parser_ctrl_s0.port] == '0)
  else $error("pmap_ingress: port %0d admitted with credit left", ingress_parser_ctrl_s0.port);

  s0_packet_fields :
  assert property (s0_packet |->
                   (ingress_parser_ctrl_s0.port == expect_port_q) &&
                   (ingress_parser_ctrl_s0.length_known == expect_known_q) &&
                   (ingress_parser_ctrl_s0.frame_length == expect_length_q) &&
                   (ingress_parser_ctrl_s0.reserved_beats == expect_reserved_q) &&
                   (ingress_parser_ctrl_s0.growth_bytes == expect_growth_q))
  else $error("pmap_ingress: s0 packet fields differ from the model");

  s0_tag_counts :
  assert property (ingress_parser_ctrl_s0.valid |-> ingress_parser_ctrl_s0.tag == expect_tag_q)
  else $error("pmap_ingress: s0 tag %0d, expected %0d", ingress_parser_ctrl_s0.tag, expect_tag_q);

  lend_cover :
  cover property (s0_packet && (ingress_parser_ctrl_s0.port != slot_owner_q));

  maint_cover :
  cover property (s0_maint);

  element_cover :
  cover property (ingress_feedback_ready && feedback_slot && offer[owner]);

endmodule

bind pmap_ingress pmap_ingress_formal_checker u_pmap_ingress_formal_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .pipe_en                       (pipe_en),
    .init_done                     (init_done),
    .s_axis_tvalid                 (s_axis_tvalid),
    .s_axis_tready                 (s_axis_tready),
    .s_axis_tkeep                  (s_axis_tkeep),
    .s_axis_tlast                  (s_axis_tlast),
    .s_axis_tuser                  (s_axis_tuser),
    .ctrl_ingress_bank             (ctrl_ingress_bank),
    .ctrl_ingress_carrier_table    (ctrl_ingress_carrier_table),
    .ctrl_ingress_maint_valid      (ctrl_ingress_maint_valid),
    .ingress_ctrl_maint_ready      (ingress_ctrl_maint_ready),
    .ctrl_ingress_maint_op         (ctrl_ingress_maint.op),
    .timebase_ingress_maint_valid  (timebase_ingress_maint_valid),
    .ingress_timebase_maint_ready  (ingress_timebase_maint_ready),
    .timebase_ingress_maint_op     (timebase_ingress_maint.op),
    .feedback_ingress_valid        (feedback_ingress_valid),
    .feedback_ingress_cid          (feedback_ingress_element.cid),
    .ingress_feedback_ready        (ingress_feedback_ready),
    .ingress_parser_ctrl_s0        (ingress_parser_ctrl_s0),
    .ingress_parser_maint_op_s0    (ingress_parser_maint_s0.op),
    .ingress_parser_maint_ctx_id_s0(ingress_parser_maint_s0.ctx_id),
    .ingress_hdrbuf_wr_en          (ingress_hdrbuf_wr_en),
    .ingress_ctrl_admit_valid      (ingress_ctrl_admit_valid),
    .ingress_pbuf_wr_en            (ingress_pbuf_wr_en),
    .ingress_pbuf_wr_addr          (ingress_pbuf_wr_addr),
    .realigner_ingress_pbuf_rd_ptr (realigner_ingress_pbuf_rd_ptr)
);
