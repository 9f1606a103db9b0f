module pmap_ingress
  import pmap_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     pipe_en,
    input  logic                                     init_done,
    input  logic           [PORTS-1:0]               s_axis_tvalid,
    output logic           [PORTS-1:0]               s_axis_tready,
    input  logic           [PORTS-1:0][  DATA_W-1:0] s_axis_tdata,
    input  logic           [PORTS-1:0][  KEEP_W-1:0] s_axis_tkeep,
    input  logic           [PORTS-1:0]               s_axis_tlast,
    input  axis_user_in_t  [PORTS-1:0]               s_axis_tuser,
    input  logic           [TOD_W-1:0]               tod,
    input  logic                                     ctrl_ingress_bank,
    input  carrier_entry_t [      1:0][CARRIERS-1:0] ctrl_ingress_carrier_table,
    input  logic                                     ctrl_ingress_maint_valid,
    output logic                                     ingress_ctrl_maint_ready,
    input  maint_t                                   ctrl_ingress_maint,
    input  logic                                     timebase_ingress_maint_valid,
    output logic                                     ingress_timebase_maint_ready,
    input  maint_t                                   timebase_ingress_maint,
    input  logic                                     feedback_ingress_valid,
    input  fb_element_t                              feedback_ingress_element,
    output logic                                     ingress_feedback_ready,
    output pkt_ctrl_t                                ingress_parser_ctrl_s0,
    output logic           [HDR_W-1:0]               ingress_parser_header_s0,
    output maint_t                                   ingress_parser_maint_s0,
    output logic                                     ingress_hdrbuf_wr_en,
    output tag_t                                     ingress_hdrbuf_wr_addr,
    output logic           [HDR_W-1:0]               ingress_hdrbuf_wr_data,
    output logic           [PORTS-1:0]               ingress_pbuf_wr_en,
    output pbuf_addr_t     [PORTS-1:0]               ingress_pbuf_wr_addr,
    output beat_t          [PORTS-1:0]               ingress_pbuf_wr_data,
    input  pbuf_addr_t     [PORTS-1:0]               realigner_ingress_pbuf_rd_ptr,
    output logic                                     ingress_ctrl_admit_valid,
    output logic                                     ingress_ctrl_admit_port
);

  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_BEATS + 1);
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned LONG_RESERVE_BEATS = WINDOW_BEATS + 1;
  localparam int unsigned KEEP_COUNT_W = BEAT_OFFSET_W + 1;
  localparam int unsigned RESERVE_SUM_W = FRAME_LEN_W + 1;
  localparam int unsigned GROWTH_W = 7;
  localparam logic [SLOT_FRAME_W-1:0] SLOT_MAINT_FIRST = SLOT_FRAME_W'(MAINT_SLOT_EVEN);
  localparam logic [SLOT_FRAME_W-1:0] SLOT_MAINT_SECOND = SLOT_FRAME_W'(MAINT_SLOT_ODD);
  localparam logic [SLOT_FRAME_W-1:0] SLOT_FEEDBACK_FIRST = SLOT_FRAME_W'(FB_SLOT_ODD);
  localparam logic [SLOT_FRAME_W-1:0] SLOT_FEEDBACK_SECOND = SLOT_FRAME_W'(FB_SLOT_EVEN);
  localparam logic [GROWTH_W-1:0] GROWTH_LIMIT = GROWTH_W'(MAX_GROWTH_BYTES);

  typedef logic [WINDOW_COUNT_W-1:0] window_count_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [KEEP_COUNT_W-1:0] keep_count_t;
  typedef logic [RESERVE_SUM_W-1:0] reserve_sum_t;

  localparam window_count_t WINDOW_SECOND_BEAT = 1;
  localparam window_count_t WINDOW_FULL = window_count_t'(WINDOW_BEATS);

  if (PORTS != 2) begin : g_ports_check
    $error("pmap_ingress slot frame is built for two ports");
  end

  if (LONG_RESERVE_BEATS >= (1 << CREDIT_W)) begin : g_credit_check
    $error("pmap_ingress credit counter too narrow");
  end

  if ($bits(ctrl_ingress_carrier_table[0][0].growth_bytes) != int'(GROWTH_W)) begin : g_growth_check
    $error("pmap_ingress growth width differs from the carrier entry");
  end

  function automatic keep_count_t keep_count(input logic [KEEP_W-1:0] keep);
    keep_count_t count;
    count = '0;
    for (int unsigned byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      count += keep_count_t'(keep[byte_index]);
    end
    return count;
  endfunction

  function automatic logic [DATA_W-1:0] keep_bytes(input logic [DATA_W-1:0] data,
                                                   input logic [KEEP_W-1:0] keep);
    logic [DATA_W-1:0] masked;
    for (int unsigned byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      masked[byte_index*8+:8] = data[byte_index*8+:8] & {8{keep[byte_index]}};
    end
    return masked;
  endfunction

  // reset release
  // Beats are refused in the first cycle after reset as well as during it, so
  // no transfer can meet state that is still leaving reset.
  logic run_q;
  logic accept_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign accept_en = pipe_en && init_done && run_q;

  // slot frame
  logic [SLOT_FRAME_W-1:0] slot_q;
  logic [SLOT_FRAME_W-1:0] slot_next;
  logic                    slot_maint;
  logic                    slot_owner;
  logic                    slot_next_maint;
  logic                    slot_next_feedback;
  logic                    slot_packet_q;
  logic                    element_wait_q;
  logic                    element_wait_next;
  logic                    take_element;

  assign slot_next = pipe_en ? slot_q + 1'b1 : slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (pipe_en) begin
      slot_q <= slot_next;
    end
  end

  assign slot_maint = (slot_q == SLOT_MAINT_FIRST) || (slot_q == SLOT_MAINT_SECOND);
  assign slot_owner = slot_q[0];

  // element waiting and packet slot, registered
  // An element counts as waiting from the cycle after it reaches the port, which
  // keeps the port off the admission path. Both flops follow every cycle because
  // the feedback fifo runs while the pipeline is frozen.
  assign element_wait_next = feedback_ingress_valid && !take_element;
  assign slot_next_maint = (slot_next == SLOT_MAINT_FIRST) || (slot_next == SLOT_MAINT_SECOND);
  assign slot_next_feedback = (slot_next == SLOT_FEEDBACK_FIRST) ||
      (slot_next == SLOT_FEEDBACK_SECOND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_wait_q <= 1'b0;
      slot_packet_q  <= 1'b1;
    end else begin
      element_wait_q <= element_wait_next;
      slot_packet_q  <= !slot_next_maint && !(slot_next_feedback && element_wait_next);
    end
  end

  // per-port splitter
  logic           [PORTS-1:0]               offer;
  logic           [PORTS-1:0]               admit;
  window_count_t  [PORTS-1:0]               window_count_q;
  logic           [PORTS-1:0]               window_last_q;
  logic           [PORTS-1:0]               stream_q;
  credit_t        [PORTS-1:0]               credit_q;
  pbuf_addr_t     [PORTS-1:0]               pbuf_wr_ptr_q;
  axis_user_in_t  [PORTS-1:0]               window_user_q;
  pbuf_addr_t     [PORTS-1:0]               window_start_q;
  frame_len_t     [PORTS-1:0]               window_length_q;
  logic           [PORTS-1:0][   HDR_W-1:0] window_header;
  carrier_entry_t [PORTS-1:0]               window_carrier;
  logic           [PORTS-1:0][GROWTH_W-1:0] window_growth;
  credit_t        [PORTS-1:0]               window_reserve;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic                           window_full;
    logic                           window_open;
    logic                           pbuf_room;
    logic                           beat_accept;
    logic                           later_beat;
    logic                           window_beat;
    window_count_t                  window_index;
    logic           [   DATA_W-1:0] beat_masked;
    logic           [   DATA_W-1:0] header_low_q;
    logic           [   DATA_W-1:0] header_high_q;
    logic           [CARRIER_W-1:0] carrier_select;
    carrier_entry_t [          1:0] carrier_entry_q;
    reserve_sum_t                   reserve_sum;
    credit_t                        reserve_short;

    // beat acceptance
    assign window_full = window_last_q[port] || (window_count_q[port] == WINDOW_FULL);
    assign window_open = !stream_q[port] && !window_full;
    assign pbuf_room = (pbuf_wr_ptr_q[port] + 1'b1) != realigner_ingress_pbuf_rd_ptr[port];
    assign s_axis_tready[port] = accept_en && pbuf_room && (stream_q[port] || window_open || admit[port]);
    assign beat_accept = s_axis_tvalid[port] && s_axis_tready[port];
    assign later_beat = beat_accept && (stream_q[port] || (admit[port] && !window_last_q[port]));
    assign window_beat = beat_accept && !later_beat;
    assign window_index = admit[port] ? '0 : window_count_q[port];

    // header offered once the window is full and the reservation has run out
    assign offer[port] = accept_en && window_full && (credit_q[port] == '0);

    // payload buffer write
    assign ingress_pbuf_wr_en[port] = beat_accept;
    assign ingress_pbuf_wr_addr[port] = pbuf_wr_ptr_q[port];
    assign ingress_pbuf_wr_data[port].data = s_axis_tdata[port];
    assign ingress_pbuf_wr_data[port].keep = s_axis_tkeep[port];
    assign ingress_pbuf_wr_data[port].last = s_axis_tlast[port];

    // window and credit state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_count_q[port] <= '0;
        window_last_q[port]  <= 1'b0;
        stream_q[port]       <= 1'b0;
        credit_q[port]       <= '0;
        pbuf_wr_ptr_q[port]  <= '0;
      end else if (pipe_en) begin
        if (beat_accept) begin
          pbuf_wr_ptr_q[port] <= pbuf_wr_ptr_q[port] + 1'b1;
        end

        if (admit[port]) begin
          window_count_q[port] <= WINDOW_COUNT_W'(window_beat);
          window_last_q[port]  <= window_beat && s_axis_tlast[port];
          stream_q[port]       <= !window_last_q[port] && !(later_beat && s_axis_tlast[port]);
        end else begin
          if (window_beat) begin
            window_count_q[port] <= window_count_q[port] + 1'b1;
            window_last_q[port]  <= s_axis_tlast[port];
          end
          if (later_beat && s_axis_tlast[port]) begin
            stream_q[port] <= 1'b0;
          end
        end

        if (admit[port]) begin
          credit_q[port] <= window_reserve[port] - 1'b1 + credit_t'(later_beat);
        end else if (!later_beat && (credit_q[port] != '0)) begin
          credit_q[port] <= credit_q[port] - 1'b1;
        end
      end
    end

    // window contents
    assign beat_masked = keep_bytes(s_axis_tdata[port], s_axis_tkeep[port]);

    always_ff @(posedge clk) begin
      if (pipe_en && window_beat) begin
        if (window_index == '0) begin
          window_user_q[port]  <= s_axis_tuser[port];
          window_start_q[port] <= pbuf_wr_ptr_q[port];
          header_low_q         <= beat_masked;
        end
        if (window_index == WINDOW_SECOND_BEAT) begin
          header_high_q <= beat_masked;
        end
        if (s_axis_tlast[port]) begin
          window_length_q[port] <= (frame_len_t'(window_index) << BEAT_OFFSET_W) +
              frame_len_t'(keep_count(s_axis_tkeep[port]));
        end
      end
    end

    // bytes past the frame end read as zero
    assign window_header[port] = {
      header_high_q & {DATA_W{window_count_q[port] > WINDOW_SECOND_BEAT}}, header_low_q
    };

    // carrier entry of both banks
    // The entries are read again in every enabled cycle from the held carrier,
    // so a shadow-bank write made before a commit is seen by the first packet
    // that samples the new bank.
    assign carrier_select = (window_beat && (window_index == '0)) ? s_axis_tuser[port].carrier :
        window_user_q[port].carrier;

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        carrier_entry_q[0] <= ctrl_ingress_carrier_table[0][carrier_select];
        carrier_entry_q[1] <= ctrl_ingress_carrier_table[1][carrier_select];
      end
    end

    assign window_carrier[port] = carrier_entry_q[ctrl_ingress_bank];
    assign window_growth[port] = (window_carrier[port].growth_bytes > GROWTH_LIMIT) ? GROWTH_LIMIT :
        window_carrier[port].growth_bytes;

    // egress beats reserved at admission
    assign reserve_sum = reserve_sum_t'(window_length_q[port]) + reserve_sum_t'(window_growth[port]) +
        reserve_sum_t'(BEAT_BYTES - 1);
    assign reserve_short = credit_t'(reserve_sum >> BEAT_OFFSET_W);
    assign window_reserve[port] = window_last_q[port] ? reserve_short : credit_t'(LONG_RESERVE_BEATS);
  end

  // slot arbitration, the owner first
  always_comb begin
    admit = '0;
    if (slot_packet_q) begin
      if (offer[slot_owner]) begin
        admit[slot_owner] = 1'b1;
      end else if (offer[!slot_owner]) begin
        admit[!slot_owner] = 1'b1;
      end
    end
  end

  // maintenance arbitration, alternating when both wait
  logic   maint_open;
  logic   maint_turn_timebase_q;
  logic   take_ctrl;
  logic   take_timebase;
  maint_t maint_next;

  assign maint_open = accept_en && slot_maint;
  assign ingress_ctrl_maint_ready = maint_open &&
      !(timebase_ingress_maint_valid && maint_turn_timebase_q);
  assign ingress_timebase_maint_ready = maint_open &&
      !(ctrl_ingress_maint_valid && !maint_turn_timebase_q);
  assign take_ctrl = ctrl_ingress_maint_valid && ingress_ctrl_maint_ready;
  assign take_timebase = timebase_ingress_maint_valid && ingress_timebase_maint_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_turn_timebase_q <= 1'b0;
    end else if (pipe_en) begin
      if (take_ctrl) begin
        maint_turn_timebase_q <= 1'b1;
      end else if (take_timebase) begin
        maint_turn_timebase_q <= 1'b0;
      end
    end
  end

  // feedback element, in any slot no port or maintenance source takes
  assign ingress_feedback_ready = accept_en && element_wait_q && !slot_maint && !(|admit);
  assign take_element = feedback_ingress_valid && ingress_feedback_ready;

  always_comb begin
    maint_next = '0;
    if (take_ctrl) begin
      maint_next = ctrl_ingress_maint;
    end else if (take_timebase) begin
      maint_next = timebase_ingress_maint;
    end else if (take_element) begin
      maint_next.op = MAINT_FEEDBACK;
      maint_next.ctx_id = feedback_ingress_element.cid;
      maint_next.key[FB_W-1:0] = feedback_ingress_element;
    end
  end

  // s0 record
  logic                  admit_any;
  logic                  admit_port;
  tag_t                  tag_q;
  pkt_ctrl_t             ctrl_next;
  pkt_ctrl_t             ctrl_s0_q;
  maint_t                maint_s0_q;
  logic      [HDR_W-1:0] header_s0_q;

  assign admit_any  = |admit;
  assign admit_port = admit[1];

  always_comb begin
    ctrl_next = '0;
    ctrl_next.tag = tag_q;
    ctrl_next.bank = ctrl_ingress_bank;
    ctrl_next.tod_sample = tod;
    if (admit_any) begin
      ctrl_next.valid          = 1'b1;
      ctrl_next.port           = admit_port;
      ctrl_next.user           = window_user_q[admit_port];
      ctrl_next.length_known   = window_last_q[admit_port];
      ctrl_next.frame_length   = window_last_q[admit_port] ? window_length_q[admit_port] : '0;
      ctrl_next.pbuf_start     = window_start_q[admit_port];
      ctrl_next.window_beats   = window_count_q[admit_port];
      ctrl_next.reserved_beats = window_last_q[admit_port] ? window_reserve[admit_port] : '0;
      ctrl_next.growth_bytes   = window_growth[admit_port];
      ctrl_next.carrier_cfg    = window_carrier[admit_port];
      ctrl_next.maint_op       = MAINT_NONE;
    end else if (take_ctrl || take_timebase || take_element) begin
      ctrl_next.valid    = 1'b1;
      ctrl_next.port     = slot_owner;
      ctrl_next.maint_op = maint_next.op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q      <= '0;
      ctrl_s0_q  <= '0;
      maint_s0_q <= '0;
    end else if (pipe_en) begin
      if (ctrl_next.valid) begin
        tag_q <= tag_q + 1'b1;
      end
      ctrl_s0_q  <= ctrl_next;
      maint_s0_q <= maint_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en && admit_any) begin
      header_s0_q <= window_header[admit_port];
    end
  end

  assign ingress_parser_ctrl_s0   = ctrl_s0_q;
  assign ingress_parser_header_s0 = header_s0_q;
  assign ingress_parser_maint_s0  = maint_s0_q;

  // header buffer write and receive count, once per packet at s0
  logic packet_s0;

  assign packet_s0 = pipe_en && ctrl_s0_q.valid && (ctrl_s0_q.maint_op == MAINT_NONE);
  assign ingress_hdrbuf_wr_en = packet_s0;
  assign ingress_hdrbuf_wr_addr = ctrl_s0_q.tag;
  assign ingress_hdrbuf_wr_data = header_s0_q;
  assign ingress_ctrl_admit_valid = packet_s0;
  assign ingress_ctrl_admit_port = ctrl_s0_q.port;

endmodule
