module pmap_realigner
  import pmap_pkg::*;
  import pmap_realigner_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pipe_en,
    input  logic           [PORTS-1:0] ingress_pbuf_wr_en,
    input  pbuf_addr_t     [PORTS-1:0] ingress_pbuf_wr_addr,
    input  beat_t          [PORTS-1:0] ingress_pbuf_wr_data,
    output pbuf_addr_t     [PORTS-1:0] realigner_ingress_pbuf_rd_ptr,
    input  realign_req_t               deparser_realigner_req_s41,
    output logic           [PORTS-1:0] realigner_egress_valid,
    output beat_t          [PORTS-1:0] realigner_egress_beat,
    output axis_user_out_t [PORTS-1:0] realigner_egress_user,
    output logic                       realigner_release_valid_s48,
    output logic                       realigner_release_port_s48,
    output tag_t                       realigner_release_tag_s48,
    output logic                       realigner_release_drop_s48,
    output count_event_t               realigner_ctrl_event_s48
);

  localparam int unsigned CONTROL_STAGES = SLOT_LEAD;

  typedef logic [MISMATCH_PENDING_W-1:0] pending_t;

  typedef struct packed {
    logic         port;
    tag_t         tag;
    logic         drop;
    mode_e        mode;
    reason_e      reason;
    crc_outcome_e crc_outcome;
  } release_t;

  // packet plan
  // Output beat j carries payload bytes up to 64 * j + 63 - shift, so the
  // payload beat that fills its lane 63 is first_index + j. Every output beat
  // reads that one beat and takes the rest from the beat read before it.
  realign_req_t  request;
  byte_shift_t   request_shift;
  byte_shift_t   request_reach;
  byte_shift_t   request_first_index;
  realign_plan_t plan_next;

  assign request = deparser_realigner_req_s41;

  always_comb begin
    request_shift = byte_shift_t'(request.new_length) - byte_shift_t'(request.source_skip);
    request_reach = byte_shift_t'(BEAT_BYTES - 1) - request_shift;
    request_first_index = request_reach >>> BEAT_OFFSET_W;

    plan_next.packet.tag = request.tag;
    plan_next.start.drop = request.drop;
    plan_next.packet.start_addr = request.pbuf_start;
    plan_next.start.first_addr = request.pbuf_start +
        $unsigned(request_first_index[PBUF_ADDR_W-1:0]);
    plan_next.start.first_index = beat_index_t'(request_first_index);
    plan_next.packet.skip_beats = beat_index_t'(request.source_skip) >> BEAT_OFFSET_W;
    plan_next.start.first_next_byte = request_reach[BYTE_SHIFT_W-1] ? '0 :
        source_len_t'(request_reach) + 1'b1;
    plan_next.packet.funnel = $unsigned(request_reach[BEAT_OFFSET_W-1:0]);
    plan_next.packet.shift = request_shift;
    plan_next.packet.source_skip = request.source_skip;
    if (request.new_length > NEW_LENGTH_W'(BEAT_BYTES)) begin
      plan_next.packet.header_lanes_first = lane_count_t'(BEAT_BYTES);
      plan_next.packet.header_lanes_second =
          lane_count_t'(request.new_length - NEW_LENGTH_W'(BEAT_BYTES));
    end else begin
      plan_next.packet.header_lanes_first  = lane_count_t'(request.new_length);
      plan_next.packet.header_lanes_second = '0;
    end
    plan_next.packet.check_length = request.check_length;
    plan_next.packet.expected_length = request.expected_length;
    plan_next.packet.user = request.user;
    plan_next.packet.header = request.new_header;
  end

  // s42
  logic          plan_valid_s42;
  logic          plan_port_s42;
  realign_plan_t plan_s42;
  release_t      release_s42;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_s42 <= 1'b0;
    end else if (pipe_en) begin
      plan_valid_s42 <= request.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      plan_port_s42           <= request.port;
      plan_s42                <= plan_next;
      release_s42.port        <= request.port;
      release_s42.tag         <= request.tag;
      release_s42.drop        <= request.drop;
      release_s42.mode        <= request.user.meta.mode;
      release_s42.reason      <= request.user.meta.reason;
      release_s42.crc_outcome <= request.user.meta.crc_outcome;
    end
  end

  // release record s43 to s47
  logic     [CONTROL_STAGES-1:0] release_valid_q;
  release_t [CONTROL_STAGES-1:0] release_q;
  logic                          release_valid_s47;
  release_t                      release_s47;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
    end else if (pipe_en) begin
      release_valid_q <= {release_valid_q[CONTROL_STAGES-2:0], plan_valid_s42};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      release_q[0] <= release_s42;
      for (int unsigned stage = 1; stage < CONTROL_STAGES; stage++) begin
        release_q[stage] <= release_q[stage-1];
      end
    end
  end

  assign release_valid_s47 = release_valid_q[CONTROL_STAGES-1];
  assign release_s47 = release_q[CONTROL_STAGES-1];

  // ports
  logic           [PORTS-1:0] port_pbuf_rd_en;
  pbuf_addr_t     [PORTS-1:0] port_pbuf_rd_addr;
  beat_t          [PORTS-1:0] pbuf_shift_rd_data;
  logic           [PORTS-1:0] port_shift_valid;
  realign_slot_t  [PORTS-1:0] port_shift_slot;
  logic           [PORTS-1:0] shift_mismatch_valid_d4;
  logic           [PORTS-1:0] shift_egress_valid_d5;
  logic           [PORTS-1:0] shift_egress_first_d5;
  tag_t           [PORTS-1:0] shift_egress_tag_d5;
  beat_t          [PORTS-1:0] shift_egress_beat_d5;
  axis_user_out_t [PORTS-1:0] shift_egress_user_d5;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int unsigned PORT_INDEX = port;
    logic plan_port_load_s42;
    assign plan_port_load_s42 = plan_valid_s42 && (plan_port_s42 == PORT_W'(PORT_INDEX));

    pmap_realigner_port u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .pipe_en             (pipe_en),
        .ingress_port_wr_en  (ingress_pbuf_wr_en[port]),
        .ingress_port_wr_last(ingress_pbuf_wr_data[port].last),
        .ingress_port_wr_keep(ingress_pbuf_wr_data[port].keep),
        .plan_port_load_s42  (plan_port_load_s42),
        .plan_port_s42       (plan_s42),
        .port_pbuf_rd_en     (port_pbuf_rd_en[port]),
        .port_pbuf_rd_addr   (port_pbuf_rd_addr[port]),
        .port_ingress_rd_ptr (realigner_ingress_pbuf_rd_ptr[port]),
        .port_shift_valid    (port_shift_valid[port]),
        .port_shift_slot     (port_shift_slot[port])
    );

    pmap_ram_1r1w #(
        .DEPTH(PBUF_DEPTH),
        .WIDTH(PBUF_W)
    ) u_pbuf (
        .clk     (clk),
        .stage_en(pipe_en),
        .rd_en   (port_pbuf_rd_en[port]),
        .rd_addr (port_pbuf_rd_addr[port]),
        .rd_data (pbuf_shift_rd_data[port]),
        .wr_en   (ingress_pbuf_wr_en[port]),
        .wr_addr (ingress_pbuf_wr_addr[port]),
        .wr_data (ingress_pbuf_wr_data[port])
    );

    pmap_realigner_shift u_shift (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .pipe_en                (pipe_en),
        .port_shift_valid       (port_shift_valid[port]),
        .port_shift_slot        (port_shift_slot[port]),
        .pbuf_shift_rd_data     (pbuf_shift_rd_data[port].data),
        .shift_mismatch_valid_d4(shift_mismatch_valid_d4[port]),
        .shift_egress_valid_d5  (shift_egress_valid_d5[port]),
        .shift_egress_first_d5  (shift_egress_first_d5[port]),
        .shift_egress_tag_d5    (shift_egress_tag_d5[port]),
        .shift_egress_beat_d5   (shift_egress_beat_d5[port]),
        .shift_egress_user_d5   (shift_egress_user_d5[port])
    );

    // The egress register holds through a stall, so its valid is gated to
    // present each beat in one enabled cycle only.
    assign realigner_egress_valid[port] = shift_egress_valid_d5[port] && pipe_en;
    assign realigner_egress_beat[port]  = shift_egress_beat_d5[port];
    assign realigner_egress_user[port]  = shift_egress_user_d5[port];
  end

  // length mismatch reports
  // A mismatch is known only when the last beat leaves, which can be long
  // after the packet's own S48 event, so it waits in a per-port count and is
  // reported with the next event of its port or in an empty event slot.
  pending_t [PORTS-1:0] mismatch_pending_q;
  pending_t [PORTS-1:0] mismatch_available;
  pending_t [PORTS-1:0] mismatch_pending_next;
  logic                 report_valid;
  logic                 report_port;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      mismatch_available[port] = mismatch_pending_q[port] +
          pending_t'(shift_mismatch_valid_d4[port]);
    end

    if (release_valid_s47) begin
      report_port  = release_s47.port;
      report_valid = (mismatch_available[release_s47.port] != '0);
    end else if (mismatch_available[0] != '0) begin
      report_port  = 1'b0;
      report_valid = 1'b1;
    end else begin
      report_port  = 1'b1;
      report_valid = (mismatch_available[1] != '0);
    end

    for (int unsigned port = 0; port < PORTS; port++) begin
      mismatch_pending_next[port] = mismatch_available[port] -
          pending_t'(report_valid && (report_port == PORT_W'(port)));
    end
  end

  // s48
  logic     release_valid_s48;
  release_t release_s48;
  logic     event_mismatch_s48;
  logic     event_port_s48;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s48  <= 1'b0;
      event_mismatch_s48 <= 1'b0;
      event_port_s48     <= 1'b0;
      mismatch_pending_q <= '0;
    end else if (pipe_en) begin
      release_valid_s48  <= release_valid_s47;
      event_mismatch_s48 <= report_valid;
      event_port_s48     <= report_port;
      mismatch_pending_q <= mismatch_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      release_s48 <= release_s47;
    end
  end

  assign realigner_release_valid_s48 = release_valid_s48;
  assign realigner_release_port_s48  = release_s48.port;
  assign realigner_release_tag_s48   = release_s48.tag;
  assign realigner_release_drop_s48  = release_s48.drop;

  // counter event, once per enabled cycle
  always_comb begin
    realigner_ctrl_event_s48.valid = release_valid_s48 && pipe_en;
    realigner_ctrl_event_s48.port = event_port_s48;
    realigner_ctrl_event_s48.drop = release_s48.drop;
    realigner_ctrl_event_s48.mode = release_s48.mode;
    realigner_ctrl_event_s48.reason = release_s48.reason;
    realigner_ctrl_event_s48.crc_outcome = release_s48.crc_outcome;
    realigner_ctrl_event_s48.length_mismatch = event_mismatch_s48 && pipe_en;
  end

endmodule
