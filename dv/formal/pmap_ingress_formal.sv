module pmap_ingress_formal
  import pmap_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_en,
    input logic                            init_done,
    input logic      [PORTS-1:0]           s_axis_tvalid,
    input logic      [PORTS-1:0]           s_axis_tlast,
    input logic      [PORTS-1:0][6:0]      last_bytes,
    input logic      [PORTS-1:0]           carrier_pick,
    input logic                            ctrl_ingress_bank,
    input logic                            ctrl_ingress_maint_valid,
    input maint_op_e                       ctrl_maint_op,
    input logic                            timebase_ingress_maint_valid,
    input maint_op_e                       timebase_maint_op,
    input logic                            feedback_ingress_valid,
    input logic      [      3:0]           element_cid,
    input logic      [PORTS-1:0]           read_advance,
    input logic      [      1:0][1:0][6:0] growth_table
);

  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_BEATS + 1);
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned LONG_RESERVE_BEATS = WINDOW_BEATS + 1;
  localparam int unsigned WINDOW_LENGTH_W = $clog2(WINDOW_BYTES + 1);
  localparam int unsigned GROWTH_W = 7;
  localparam int unsigned PROBED_CARRIERS = 2;
  localparam int unsigned ELEMENT_CID_W = 4;

  typedef logic [WINDOW_COUNT_W-1:0] window_count_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [WINDOW_LENGTH_W-1:0] window_length_t;
  typedef logic [GROWTH_W-1:0] growth_t;
  typedef logic [WINDOW_LENGTH_W:0] reserve_bytes_t;


  function automatic logic [KEEP_W-1:0] keep_mask(input logic [6:0] bytes);
    logic [KEEP_W-1:0] mask;
    for (int unsigned byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      mask[byte_index] = (7'(byte_index) < bytes);
    end
    return mask;
  endfunction

  // unit under test, with zero data and a small carrier table
  logic           [PORTS-1:0]               s_axis_tready;
  logic           [PORTS-1:0][  DATA_W-1:0] s_axis_tdata;
  logic           [PORTS-1:0][  KEEP_W-1:0] s_axis_tkeep;
  axis_user_in_t  [PORTS-1:0]               s_axis_tuser;
  carrier_entry_t [      1:0][CARRIERS-1:0] carrier_table;
  logic           [PORTS-1:0][         6:0] beat_bytes;
  maint_t                                   ctrl_ingress_maint;
  maint_t                                   timebase_ingress_maint;
  fb_element_t                              feedback_ingress_element;
  logic                                     ingress_feedback_ready;
  logic                                     ingress_ctrl_maint_ready;
  logic                                     ingress_timebase_maint_ready;
  pkt_ctrl_t                                ingress_parser_ctrl_s0;
  logic           [HDR_W-1:0]               ingress_parser_header_s0;
  maint_t                                   ingress_parser_maint_s0;
  logic                                     ingress_hdrbuf_wr_en;
  tag_t                                     ingress_hdrbuf_wr_addr;
  logic           [HDR_W-1:0]               ingress_hdrbuf_wr_data;
  logic           [PORTS-1:0]               ingress_pbuf_wr_en;
  pbuf_addr_t     [PORTS-1:0]               ingress_pbuf_wr_addr;
  beat_t          [PORTS-1:0]               ingress_pbuf_wr_data;
  pbuf_addr_t     [PORTS-1:0]               read_ptr_q;
  logic                                     ingress_ctrl_admit_valid;
  logic                                     ingress_ctrl_admit_port;

  for (genvar port = 0; port < PORTS; port++) begin : g_drive
    assign beat_bytes[port] = s_axis_tlast[port] ? last_bytes[port] : 7'(BEAT_BYTES);
    assign s_axis_tdata[port] = '0;
    assign s_axis_tkeep[port] = keep_mask(beat_bytes[port]);
    assign s_axis_tuser[port].tod = '0;
    assign s_axis_tuser[port].direction = 1'b0;
    assign s_axis_tuser[port].carrier = CARRIER_W'(carrier_pick[port]);
  end

  always_comb begin
    carrier_table = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned carrier = 0; carrier < PROBED_CARRIERS; carrier++) begin
        carrier_table[bank][carrier].growth_bytes = growth_table[bank][carrier];
      end
    end
  end

  always_comb begin
    ctrl_ingress_maint = '0;
    ctrl_ingress_maint.op = ctrl_maint_op;
    timebase_ingress_maint = '0;
    timebase_ingress_maint.op = timebase_maint_op;
    feedback_ingress_element = '0;
    feedback_ingress_element.cid = ctx_id_t'(element_cid);
  end

  pmap_ingress u_dut (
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
      .tod                          ('0),
      .ctrl_ingress_bank            (ctrl_ingress_bank),
      .ctrl_ingress_carrier_table   (carrier_table),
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
      .ingress_parser_header_s0     (ingress_parser_header_s0),
      .ingress_parser_maint_s0      (ingress_parser_maint_s0),
      .ingress_hdrbuf_wr_en         (ingress_hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr       (ingress_hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data       (ingress_hdrbuf_wr_data),
      .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
      .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
      .ingress_pbuf_wr_data         (ingress_pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(read_ptr_q),
      .ingress_ctrl_admit_valid     (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port      (ingress_ctrl_admit_port)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // growth allowance of the two carriers in use, per bank, fixed for the run
  logic [1:0][PROBED_CARRIERS-1:0][GROWTH_W-1:0] growth_table_q;

  always_ff @(posedge clk) begin
    growth_table_q <= growth_table;
  end

  always_comb begin
    if (started_q) begin
      assume (growth_table == growth_table_q);
    end
  end

  // cycle history for the input rules
  logic                               running_q;
  logic                               init_done_q;
  logic      [        PORTS-1:0]      stalled_q;
  logic      [        PORTS-1:0]      stalled_last_q;
  logic      [        PORTS-1:0][6:0] stalled_bytes_q;
  logic      [        PORTS-1:0]      stalled_carrier_q;
  logic                               ctrl_waiting_q;
  maint_op_e                          ctrl_waiting_op_q;
  logic                               timebase_waiting_q;
  maint_op_e                          timebase_waiting_op_q;
  logic                               element_held_q;
  logic      [ELEMENT_CID_W-1:0]      element_held_cid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q             <= 1'b0;
      init_done_q           <= 1'b0;
      stalled_q             <= '0;
      stalled_last_q        <= '0;
      stalled_bytes_q       <= '0;
      stalled_carrier_q     <= '0;
      ctrl_waiting_q        <= 1'b0;
      ctrl_waiting_op_q     <= MAINT_NONE;
      timebase_waiting_q    <= 1'b0;
      timebase_waiting_op_q <= MAINT_NONE;
      element_held_q        <= 1'b0;
      element_held_cid_q    <= '0;
    end else begin
      running_q             <= 1'b1;
      init_done_q           <= init_done;
      stalled_q             <= s_axis_tvalid & ~s_axis_tready;
      stalled_last_q        <= s_axis_tlast;
      stalled_bytes_q       <= last_bytes;
      stalled_carrier_q     <= carrier_pick;
      ctrl_waiting_q        <= ctrl_ingress_maint_valid && !ingress_ctrl_maint_ready;
      ctrl_waiting_op_q     <= ctrl_maint_op;
      timebase_waiting_q    <= timebase_ingress_maint_valid && !ingress_timebase_maint_ready;
      timebase_waiting_op_q <= timebase_maint_op;
      element_held_q        <= feedback_ingress_valid && !ingress_feedback_ready;
      element_held_cid_q    <= element_cid;
    end
  end

  // input rules
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!running_q) begin
      assume (!init_done);
    end
    if (init_done_q) begin
      assume (init_done);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (s_axis_tvalid[port] && s_axis_tlast[port]) begin
        assume ((last_bytes[port] != '0) && (last_bytes[port] <= 7'(BEAT_BYTES)));
      end
      if (stalled_q[port]) begin
        assume (s_axis_tvalid[port]);
        assume (s_axis_tlast[port] == stalled_last_q[port]);
        assume (carrier_pick[port] == stalled_carrier_q[port]);
        if (s_axis_tlast[port]) begin
          assume (last_bytes[port] == stalled_bytes_q[port]);
        end
      end
    end
    if (ctrl_ingress_maint_valid) begin
      assume (ctrl_maint_op != MAINT_NONE);
    end
    if (timebase_ingress_maint_valid) begin
      assume (timebase_maint_op != MAINT_NONE);
    end
    if (ctrl_waiting_q) begin
      assume (ctrl_ingress_maint_valid && (ctrl_maint_op == ctrl_waiting_op_q));
    end
    if (timebase_waiting_q) begin
      assume (timebase_ingress_maint_valid && (timebase_maint_op == timebase_waiting_op_q));
    end
    if (element_held_q) begin
      assume (feedback_ingress_valid && (element_cid == element_held_cid_q));
    end
  end

  // reference model of the slot frame, the header windows and the credits
  logic           [SLOT_FRAME_W-1:0] frame_q;
  tag_t                              tag_q;
  logic                              maint_last_known_q;
  logic                              maint_last_timebase_q;
  window_count_t  [       PORTS-1:0] window_count_q;
  logic           [       PORTS-1:0] window_last_q;
  logic           [       PORTS-1:0] stream_q;
  credit_t        [       PORTS-1:0] credit_q;
  pbuf_addr_t     [       PORTS-1:0] write_ptr_q;
  window_length_t [       PORTS-1:0] window_length_q;
  logic           [       PORTS-1:0] window_carrier_q;

  logic                              open;
  logic                              maint_slot;
  logic                              feedback_slot;
  logic                              packet_slot;
  logic                              element_waiting_q;
  logic                              take_element;
  logic                              owner;
  logic           [       PORTS-1:0] window_full;
  growth_t        [       PORTS-1:0] table_growth;
  growth_t        [       PORTS-1:0] growth;
  reserve_bytes_t [       PORTS-1:0] reserve_bytes;
  credit_t        [       PORTS-1:0] reserve;
  logic           [       PORTS-1:0] offer;
  logic           [       PORTS-1:0] admit;
  logic           [       PORTS-1:0] ready;
  logic           [       PORTS-1:0] accept;
  logic           [       PORTS-1:0] later_beat;
  logic           [       PORTS-1:0] window_beat;
  logic                              maint_either;
  logic                              take_ctrl;
  logic                              take_timebase;
  logic                              admit_any;
  logic                              admit_port;

  assign open = pipe_en && init_done;
  assign maint_slot = (frame_q == SLOT_FRAME_W'(MAINT_SLOT_EVEN)) ||
      (frame_q == SLOT_FRAME_W'(MAINT_SLOT_ODD));
  assign feedback_slot = (frame_q == SLOT_FRAME_W'(FB_SLOT_EVEN)) ||
      (frame_q == SLOT_FRAME_W'(FB_SLOT_ODD));
  assign packet_slot = !maint_slot && !(feedback_slot && element_waiting_q);
  assign owner = frame_q[0];

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      window_full[port] = window_last_q[port] ||
          (window_count_q[port] == window_count_t'(WINDOW_BEATS));
      table_growth[port] = growth_table[ctrl_ingress_bank][window_carrier_q[port]];
      growth[port] = (table_growth[port] > growth_t'(MAX_GROWTH_BYTES)) ?
          growth_t'(MAX_GROWTH_BYTES) : table_growth[port];
      reserve_bytes[port] = reserve_bytes_t'(window_length_q[port]) + reserve_bytes_t'(growth[port]);
      reserve[port] = window_last_q[port] ?
          credit_t'((reserve_bytes[port] + reserve_bytes_t'(BEAT_BYTES - 1)) / reserve_bytes_t'(BEAT_BYTES)) :
          credit_t'(LONG_RESERVE_BEATS);
      offer[port] = open && window_full[port] && (credit_q[port] == '0);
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
    take_element = open && element_waiting_q && !maint_slot && !admit_any;

    for (int unsigned port = 0; port < PORTS; port++) begin
      ready[port] = open && ((write_ptr_q[port] + 1'b1) != read_ptr_q[port]) &&
          (stream_q[port] || (!window_last_q[port] &&
          (window_count_q[port] != window_count_t'(WINDOW_BEATS))) || admit[port]);
      accept[port] = s_axis_tvalid[port] && ready[port];
      later_beat[port] = accept[port] && (stream_q[port] || (admit[port] && !window_last_q[port]));
      window_beat[port] = accept[port] && !later_beat[port];
    end

    // Both requests waiting before any has been taken may go either way. The
    // unit's choice is read from its ready outputs and fixes the alternation.
    maint_either = open && maint_slot && ctrl_ingress_maint_valid && timebase_ingress_maint_valid &&
        !maint_last_known_q;
    take_ctrl = open && maint_slot && ctrl_ingress_maint_valid &&
        (!timebase_ingress_maint_valid ||
        (maint_last_known_q ? maint_last_timebase_q : ingress_ctrl_maint_ready));
    take_timebase = open && maint_slot && timebase_ingress_maint_valid &&
        (!ctrl_ingress_maint_valid ||
        (maint_last_known_q ? !maint_last_timebase_q : ingress_timebase_maint_ready));
  end

  // an element offered since the last cycle and not taken is waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_waiting_q <= 1'b0;
    end else begin
      element_waiting_q <= feedback_ingress_valid && !take_element;
    end
  end

  // model state, moved in enabled cycles only
  logic                           expect_packet_q;
  logic                           expect_port_q;
  logic                           expect_known_q;
  frame_len_t                     expect_length_q;
  logic       [              2:0] expect_reserved_q;
  growth_t                        expect_growth_q;
  logic                           expect_maint_q;
  maint_op_e                      expect_op_q;
  logic                           expect_element_q;
  logic       [ELEMENT_CID_W-1:0] expect_cid_q;
  tag_t                           expect_tag_q;
  logic                           owner_offered_q;
  logic                           slot_owner_q;
  logic                           slot_maint_q;
  credit_t    [        PORTS-1:0] admitted_credit_q;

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
      expect_cid_q          <= '0;
      expect_element_q      <= 1'b0;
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
      expect_op_q <= take_ctrl ? ctrl_maint_op : take_timebase ? timebase_maint_op :
          take_element ? MAINT_FEEDBACK : MAINT_NONE;
      expect_cid_q <= element_cid;
      expect_element_q <= take_element;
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
          window_length_q[port] <= window_beat[port] ? window_length_t'(beat_bytes[port]) : '0;
          if (window_beat[port]) begin
            window_carrier_q[port] <= carrier_pick[port];
          end
          credit_q[port] <= reserve[port] - 1'b1 + credit_t'(later_beat[port]);
        end else begin
          if (window_beat[port]) begin
            window_count_q[port]  <= window_count_q[port] + 1'b1;
            window_last_q[port]   <= s_axis_tlast[port];
            window_length_q[port] <= window_length_q[port] + window_length_t'(beat_bytes[port]);
            if (window_count_q[port] == '0) begin
              window_carrier_q[port] <= carrier_pick[port];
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
  logic             s0_packet;
  logic             s0_maint;
  logic [PORTS+2:0] slot_entries;

  assign s0_packet = ingress_parser_ctrl_s0.valid && (ingress_parser_ctrl_s0.maint_op == MAINT_NONE);
  assign s0_maint = ingress_parser_ctrl_s0.valid && (ingress_parser_ctrl_s0.maint_op != MAINT_NONE);

  // checks
  always_comb begin
    if (rst_n) begin
      // beat acceptance and the payload buffer write
      for (int unsigned port = 0; port < PORTS; port++) begin
        assert (s_axis_tready[port] == ready[port]);
        assert (ingress_pbuf_wr_en[port] == accept[port]);
        if (accept[port]) begin
          assert (ingress_pbuf_wr_addr[port] == write_ptr_q[port]);
        end
      end

      // one entry per slot
      slot_entries = {u_dut.admit, u_dut.take_ctrl, u_dut.take_timebase, u_dut.take_element};
      assert ((slot_entries & (slot_entries - 1'b1)) == '0);

      // maintenance slots at counts 30 and 63 only
      if (ingress_ctrl_maint_ready || ingress_timebase_maint_ready) begin
        assert (open && maint_slot);
      end
      if (maint_either) begin
        assert (ingress_ctrl_maint_ready != ingress_timebase_maint_ready);
      end
      assert (take_ctrl == (ctrl_ingress_maint_valid && ingress_ctrl_maint_ready));
      assert (take_timebase == (timebase_ingress_maint_valid && ingress_timebase_maint_ready));
      assert (s0_maint == expect_maint_q);
      if (expect_maint_q) begin
        assert (ingress_parser_ctrl_s0.maint_op == expect_op_q);
        assert (ingress_parser_maint_s0.op == expect_op_q);
      end

      // elements in feedback slots and in slots no port claims, never in maintenance slots
      assert (ingress_feedback_ready == take_element);
      if (ingress_feedback_ready) begin
        assert (feedback_ingress_valid && !maint_slot && (feedback_slot || (offer == '0)));
      end
      if (expect_element_q) begin
        assert (expect_maint_q && (expect_op_q == MAINT_FEEDBACK) && !expect_packet_q);
        assert (ingress_parser_maint_s0.ctx_id == ctx_id_t'(expect_cid_q));
        assert (ingress_parser_maint_s0.key == (CTX_KEY_WORDS * 32)'(expect_cid_q));
        assert (!ingress_hdrbuf_wr_en && !ingress_ctrl_admit_valid);
      end
      if (slot_maint_q) begin
        assert (!s0_packet);
      end

      // the owner wins its offered slot
      if (owner_offered_q) begin
        assert (s0_packet && (ingress_parser_ctrl_s0.port == slot_owner_q));
      end

      // the header admitted follows the model, credit run out included
      assert (s0_packet == expect_packet_q);
      if (s0_packet) begin
        assert (admitted_credit_q[ingress_parser_ctrl_s0.port] == '0);
        assert (ingress_parser_ctrl_s0.port == expect_port_q);
        assert (ingress_parser_ctrl_s0.length_known == expect_known_q);
        assert (ingress_parser_ctrl_s0.frame_length == expect_length_q);
        assert (ingress_parser_ctrl_s0.reserved_beats == expect_reserved_q);
        assert (ingress_parser_ctrl_s0.growth_bytes == expect_growth_q);
      end
      if (ingress_parser_ctrl_s0.valid) begin
        assert (ingress_parser_ctrl_s0.tag == expect_tag_q);
      end
    end
  end

  // state correspondence, which also closes the induction
  always_comb begin
    if (rst_n) begin
      assert (u_dut.run_q == running_q);
      assert (u_dut.slot_q == frame_q);
      assert (u_dut.tag_q == tag_q);
      assert (u_dut.maint_turn_timebase_q == (maint_last_known_q && !maint_last_timebase_q));
      assert (u_dut.element_wait_q == element_waiting_q);
      assert (u_dut.slot_packet_q == packet_slot);
      if (element_waiting_q) begin
        assert (element_held_q);
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        assert (u_dut.window_count_q[port] == window_count_q[port]);
        assert (u_dut.window_last_q[port] == window_last_q[port]);
        assert (u_dut.stream_q[port] == stream_q[port]);
        assert (u_dut.credit_q[port] == credit_q[port]);
        assert (u_dut.pbuf_wr_ptr_q[port] == write_ptr_q[port]);
        assert (credit_q[port] <= credit_t'(LONG_RESERVE_BEATS));
        assert (window_count_q[port] <= window_count_t'(WINDOW_BEATS));
        if (stream_q[port]) begin
          assert ((window_count_q[port] == '0) && !window_last_q[port]);
        end
        if (window_last_q[port]) begin
          assert (window_count_q[port] != '0);
          assert (u_dut.window_length_q[port] == frame_len_t'(window_length_q[port]));
          assert (window_length_q[port] > window_length_t'((window_count_q[port] - 1'b1) * BEAT_BYTES));
          assert (window_length_q[port] <= window_length_t'(window_count_q[port] * BEAT_BYTES));
        end else begin
          assert (window_length_q[port] == window_length_t'(window_count_q[port] * BEAT_BYTES));
        end
        if (window_last_q[port] || (window_count_q[port] != '0)) begin
          assert (u_dut.window_user_q[port].carrier == CARRIER_W'(window_carrier_q[port]));
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_link
    always_comb begin
      if (rst_n && (window_last_q[port] || (window_count_q[port] != '0))) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          assert (u_dut.g_port[port].carrier_entry_q[bank].growth_bytes ==
                  growth_table_q[bank][window_carrier_q[port]]);
        end
      end
    end
  end

  // payload buffer reader, never past the writer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (read_advance[port] && (read_ptr_q[port] != write_ptr_q[port])) begin
          read_ptr_q[port] <= read_ptr_q[port] + 1'b1;
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (s0_packet && (ingress_parser_ctrl_s0.port != slot_owner_q));
      cover (s0_maint && (frame_q == SLOT_FRAME_W'(MAINT_SLOT_EVEN + 1)));
      cover (s0_packet && !ingress_parser_ctrl_s0.length_known && (credit_q[0] == credit_t'(4)));
      cover (s0_packet && (ingress_parser_ctrl_s0.reserved_beats == 3'd4));
      cover (stream_q[1] && (credit_q[1] != '0) && s_axis_tready[1] && s_axis_tvalid[1]);
      cover (ingress_feedback_ready && feedback_slot && offer[owner]);
      cover (ingress_feedback_ready && !feedback_slot);
      cover (s0_maint && (ingress_parser_ctrl_s0.maint_op == MAINT_FEEDBACK) &&
             (frame_q == SLOT_FRAME_W'(FB_SLOT_ODD + 1)));
    end
  end

endmodule
