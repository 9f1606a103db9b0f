module pmap_egress_formal_checker
  import pmap_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned ENABLE_FILL_LIMIT = 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic           [         PORTS-1:0]             realigner_egress_valid,
    input beat_t          [         PORTS-1:0]             realigner_egress_beat,
    input axis_user_out_t [         PORTS-1:0]             realigner_egress_user,
    input logic           [         PORTS-1:0]             m_axis_tvalid,
    input logic           [         PORTS-1:0]             m_axis_tready,
    input logic           [         PORTS-1:0][DATA_W-1:0] m_axis_tdata,
    input logic           [         PORTS-1:0][KEEP_W-1:0] m_axis_tkeep,
    input logic           [         PORTS-1:0]             m_axis_tlast,
    input axis_user_out_t [         PORTS-1:0]             m_axis_tuser,
    input logic           [PIPE_EN_COPIES-1:0]             egress_pipe_en
);

  localparam int unsigned MODEL_DEPTH = SKID_DEPTH + 2;
  localparam int unsigned COUNT_W = $clog2(MODEL_DEPTH + 1);

  typedef struct packed {
    axis_user_out_t user;
    beat_t          beat;
  } egress_word_t;

  typedef logic [COUNT_W-1:0] count_t;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // every beat that arrived and has not been handed over, oldest first
  count_t [PORTS-1:0] pending_count_q;
  logic   [PORTS-1:0] enable_limit_ok;
  logic               enable_expected_q;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    egress_word_t [MODEL_DEPTH-1:0] pending_q;
    egress_word_t [MODEL_DEPTH-1:0] view;
    count_t                         view_count;
    egress_word_t                   arrival;
    egress_word_t                   presented;
    logic                           handshake;

    assign arrival.beat = realigner_egress_beat[port];
    assign arrival.user = realigner_egress_user[port];
    assign presented.beat.data = m_axis_tdata[port];
    assign presented.beat.keep = m_axis_tkeep[port];
    assign presented.beat.last = m_axis_tlast[port];
    assign presented.user = m_axis_tuser[port];
    assign handshake = m_axis_tvalid[port] && m_axis_tready[port];
    assign view_count = pending_count_q[port] + count_t'(realigner_egress_valid[port]);
    assign enable_limit_ok[port] = (32'(pending_count_q[port]) <= ENABLE_FILL_LIMIT);

    always_comb begin
      for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
        if (count_t'(index) < pending_count_q[port]) begin
          view[index] = pending_q[index];
        end else if ((count_t'(index) == pending_count_q[port]) && realigner_egress_valid[port]) begin
          view[index] = arrival;
        end else begin
          view[index] = '0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_count_q[port] <= '0;
      end else begin
        pending_count_q[port] <= view_count - count_t'(handshake);
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
        if (!handshake) begin
          pending_q[index] <= view[index];
        end else if (index + 1 < MODEL_DEPTH) begin
          pending_q[index] <= view[index+1];
        end else begin
          pending_q[index] <= '0;
        end
      end
    end

    // nothing lost, duplicated or reordered
    beat_valid_pending :
    assert property (m_axis_tvalid[port] == (view_count != '0))
    else
      $error(
          "pmap_egress: m%0d tvalid %0d with %0d beats owed", port, m_axis_tvalid[port], view_count
      );

    beat_in_order :
    assert property (m_axis_tvalid[port] |-> presented == view[0])
    else $error("pmap_egress: m%0d presents a beat other than the oldest owed", port);

    skid_within_depth :
    assert property (32'(pending_count_q[port]) <= SKID_DEPTH)
    else
      $error("pmap_egress: m%0d holds %0d beats, past the skid depth", port, pending_count_q[port]);

    skid_depth_cover :
    cover property (32'(pending_count_q[port]) == ENABLE_FILL_LIMIT + 2);
  end

  // enable registered from the previous cycle's fill levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_expected_q <= 1'b1;
    end else begin
      enable_expected_q <= &enable_limit_ok;
    end
  end

  enable_from_previous_fill :
  assert property (egress_pipe_en == {PIPE_EN_COPIES{enable_expected_q}})
  else $error("pmap_egress: pipeline enable differs from the previous cycle's fill levels");

endmodule

bind pmap_egress pmap_egress_formal_checker u_pmap_egress_formal_checker (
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
    .egress_pipe_en        (egress_pipe_en)
);
