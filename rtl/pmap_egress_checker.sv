module pmap_egress_checker
  import pmap_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned SKID_FILL_LIMIT = 1,
    parameter int unsigned SKID_ENABLE_DELAY = 2,
    parameter int unsigned SKID_FILL_W = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic           [         PORTS-1:0]                  realigner_egress_valid,
    input beat_t          [         PORTS-1:0]                  realigner_egress_beat,
    input axis_user_out_t [         PORTS-1:0]                  realigner_egress_user,
    input logic           [         PORTS-1:0]                  m_axis_tvalid,
    input logic           [         PORTS-1:0]                  m_axis_tready,
    input logic           [         PORTS-1:0][     DATA_W-1:0] m_axis_tdata,
    input logic           [         PORTS-1:0][     KEEP_W-1:0] m_axis_tkeep,
    input logic           [         PORTS-1:0]                  m_axis_tlast,
    input axis_user_out_t [         PORTS-1:0]                  m_axis_tuser,
    input logic           [PIPE_EN_COPIES-1:0]                  egress_pipe_en,
    input logic           [         PORTS-1:0][SKID_FILL_W-1:0] skid_fill_q
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic [PORTS-1:0] skid_below_limit;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign skid_below_limit[port] = (32'(skid_fill_q[port]) <= SKID_FILL_LIMIT);

    // axi4-stream master rules
    valid_known :
    assert property (!$isunknown(m_axis_tvalid[port]))
    else $error("pmap_egress: m%0d tvalid unknown", port);

    payload_known :
    assert property (m_axis_tvalid[port] |-> !$isunknown(
        {m_axis_tkeep[port], m_axis_tlast[port], m_axis_tuser[port]}
    ))
    else $error("pmap_egress: m%0d sideband unknown while valid", port);

    valid_held :
    assert property (m_axis_tvalid[port] && !m_axis_tready[port] |=> m_axis_tvalid[port])
    else $error("pmap_egress: m%0d tvalid dropped without a handshake", port);

    payload_stable :
    assert property (m_axis_tvalid[port] && !m_axis_tready[port] |=> $stable(
        m_axis_tdata[port]
    ) && $stable(
        m_axis_tkeep[port]
    ) && $stable(
        m_axis_tlast[port]
    ) && $stable(
        m_axis_tuser[port]
    ))
    else $error("pmap_egress: m%0d payload changed under backpressure", port);

    // arrivals only in enabled cycles
    arrival_enabled :
    assert property (realigner_egress_valid[port] |-> egress_pipe_en[0])
    else $error("pmap_egress: beat for port %0d arrived in a frozen cycle", port);

    // an arrival into an empty skid is presented at once
    fall_through :
    assert property (realigner_egress_valid[port] && (skid_fill_q[port] == '0)
                     |-> m_axis_tvalid[port]
                     && (m_axis_tdata[port] == realigner_egress_beat[port].data)
                     && (m_axis_tkeep[port] == realigner_egress_beat[port].keep)
                     && (m_axis_tlast[port] == realigner_egress_beat[port].last)
                     && (m_axis_tuser[port] == realigner_egress_user[port]))
    else $error("pmap_egress: m%0d arrival into an empty skid not presented", port);

    // skid occupancy
    skid_no_overflow :
    assert property (32'(skid_fill_q[port]) <= SKID_DEPTH)
    else $error("pmap_egress: skid %0d overflow (%0d)", port, skid_fill_q[port]);

    skid_enable_bound :
    assert property (32'(skid_fill_q[port]) <= SKID_FILL_LIMIT + SKID_ENABLE_DELAY)
    else $error("pmap_egress: skid %0d fill %0d past the enable bound", port, skid_fill_q[port]);

    skid_no_underflow :
    assert property ((skid_fill_q[port] == '0) && !realigner_egress_valid[port]
                     |-> !m_axis_tvalid[port])
    else $error("pmap_egress: m%0d valid with an empty skid and no arrival", port);

    skid_full_cover :
    cover property (32'(skid_fill_q[port]) == SKID_FILL_LIMIT + SKID_ENABLE_DELAY);
  end

  // A simulation starts from random flop values, and a reset already low at time
  // zero gives the flops no edge, so the reset checks start at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // no beat offered in reset
  /* verilator lint_off SYNCASYNCNET */
  valid_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |-> m_axis_tvalid == '0)
  else $error("pmap_egress: tvalid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // registered enable, a function of the previous fill levels only
  enable_from_fill :
  assert property (egress_pipe_en == {PIPE_EN_COPIES{$past(&skid_below_limit)}})
  else $error("pmap_egress: pipeline enable does not follow the registered fill levels");

  enable_copies_equal :
  assert property ((egress_pipe_en == '0) || (egress_pipe_en == '1))
  else $error("pmap_egress: pipeline enable copies differ");

endmodule

bind pmap_egress pmap_egress_checker #(
    .SKID_DEPTH       (SKID_DEPTH),
    .SKID_FILL_LIMIT  (SKID_FILL_LIMIT),
    .SKID_ENABLE_DELAY(SKID_ENABLE_DELAY),
    .SKID_FILL_W      (SKID_FILL_W)
) u_pmap_egress_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .realigner_egress_valid(realigner_egress_valid),
    .realigner_egress_beat (realigner_egress_beat),
    .realigner_egress_user (realigner_egress_user),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tkeep          (m_axis_tkeep),
    .m_axis_tlast          (m_axis_tlast),
    .m_axis_tuser          (m_axis_tuser),
    .egress_pipe_en        (egress_pipe_en),
    .skid_fill_q           (skid_fill_q)
);
