module pmap_egress
  import pmap_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic           [         PORTS-1:0]             realigner_egress_valid,
    input  beat_t          [         PORTS-1:0]             realigner_egress_beat,
    input  axis_user_out_t [         PORTS-1:0]             realigner_egress_user,
    output logic           [         PORTS-1:0]             m_axis_tvalid,
    input  logic           [         PORTS-1:0]             m_axis_tready,
    output logic           [         PORTS-1:0][DATA_W-1:0] m_axis_tdata,
    output logic           [         PORTS-1:0][KEEP_W-1:0] m_axis_tkeep,
    output logic           [         PORTS-1:0]             m_axis_tlast,
    output axis_user_out_t [         PORTS-1:0]             m_axis_tuser,
    output logic           [PIPE_EN_COPIES-1:0]             egress_pipe_en
);

  // The enable falls two edges after a skid passes the limit (fill register,
  // then enable register), and one beat per port can arrive in each of those
  // cycles. The fill therefore peaks at SKID_FILL_LIMIT + 2, one below the depth.
  localparam int unsigned SKID_FILL_LIMIT = 1;
  localparam int unsigned SKID_ENABLE_DELAY = 2;
  localparam int unsigned SKID_MARGIN = 1;
  localparam int unsigned SKID_DEPTH = SKID_FILL_LIMIT + SKID_ENABLE_DELAY + SKID_MARGIN;
  localparam int unsigned SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_FILL_W = $clog2(SKID_DEPTH + 1);

  // skid word
  typedef struct packed {
    axis_user_out_t user;
    beat_t          beat;
  } egress_skid_entry_t;

  typedef logic [SKID_PTR_W-1:0] skid_ptr_t;
  typedef logic [SKID_FILL_W-1:0] skid_fill_t;

  if ((1 << SKID_PTR_W) != SKID_DEPTH) begin : g_depth_check
    $error("pmap_egress needs a power-of-two skid depth");
  end

  skid_fill_t [PORTS-1:0] skid_fill_q;
  logic       [PORTS-1:0] skid_below_limit;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    egress_skid_entry_t skid_entry  [SKID_DEPTH];
    egress_skid_entry_t arrival;
    egress_skid_entry_t presented;
    skid_ptr_t          skid_head_q;
    skid_ptr_t          skid_tail_q;
    logic               skid_empty;
    logic               skid_push;
    logic               skid_pop;

    assign arrival.beat = realigner_egress_beat[port];
    assign arrival.user = realigner_egress_user[port];
    assign skid_empty = (skid_fill_q[port] == '0);

    // an arrival into an empty skid goes straight to the port
    assign presented = skid_empty ? arrival : skid_entry[skid_head_q];
    assign m_axis_tvalid[port] = !skid_empty || realigner_egress_valid[port];
    assign m_axis_tdata[port] = presented.beat.data;
    assign m_axis_tkeep[port] = presented.beat.keep;
    assign m_axis_tlast[port] = presented.beat.last;
    assign m_axis_tuser[port] = presented.user;

    assign skid_pop = !skid_empty && m_axis_tready[port];
    assign skid_push = realigner_egress_valid[port] && !(skid_empty && m_axis_tready[port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skid_head_q       <= '0;
        skid_tail_q       <= '0;
        skid_fill_q[port] <= '0;
      end else begin
        if (skid_push) begin
          skid_tail_q <= skid_tail_q + 1'b1;
        end
        if (skid_pop) begin
          skid_head_q <= skid_head_q + 1'b1;
        end
        if (skid_push && !skid_pop) begin
          skid_fill_q[port] <= skid_fill_q[port] + 1'b1;
        end else if (skid_pop && !skid_push) begin
          skid_fill_q[port] <= skid_fill_q[port] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (skid_push) begin
        skid_entry[skid_tail_q] <= arrival;
      end
    end

    assign skid_below_limit[port] = (skid_fill_q[port] <= skid_fill_t'(SKID_FILL_LIMIT));
  end

  // global enable, registered from the fill levels only and copied for fan-out
  logic [PIPE_EN_COPIES-1:0] pipe_en_q;

  // cleared on the clock, because it reaches the context state write pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_en_q <= '1;
    end else begin
      pipe_en_q <= {PIPE_EN_COPIES{&skid_below_limit}};
    end
  end

  assign egress_pipe_en = pipe_en_q;

endmodule
