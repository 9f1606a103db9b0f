module pmap_egress_formal
  import pmap_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned ENABLE_FILL_LIMIT = 1,
    localparam int unsigned PROBE_BITS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [PORTS-1:0]                 arrive,
    input logic [PORTS-1:0][PROBE_BITS-1:0] arrive_probe,
    input logic [PORTS-1:0]                 m_axis_tready
);

  localparam int unsigned MODEL_DEPTH = SKID_DEPTH + 2;
  localparam int unsigned COUNT_W = $clog2(MODEL_DEPTH + 1);

  typedef logic [PROBE_BITS-1:0] probe_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Only the probe bits carry symbolic values. Every other data, keep and user
  // bit is tied to zero, and the checks read the probe bits alone, so the unread
  // skid bits drop out of the proof.
  function automatic beat_t probe_beat(input probe_t probe);
    beat_t beat;
    beat = '0;
    beat.data[0] = probe[0];
    beat.data[1] = probe[1];
    beat.data[DATA_W-1] = probe[2];
    beat.keep[0] = probe[3];
    beat.keep[KEEP_W-1] = probe[4];
    beat.last = probe[5];
    return beat;
  endfunction

  function automatic axis_user_out_t probe_user(input probe_t probe);
    logic [USER_OUT_W-1:0] user;
    user = '0;
    user[0] = probe[6];
    user[USER_OUT_W-1] = probe[7];
    return axis_user_out_t'(user);
  endfunction

  logic           [         PORTS-1:0]             m_axis_tvalid;
  logic           [         PORTS-1:0][DATA_W-1:0] m_axis_tdata;
  logic           [         PORTS-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic           [         PORTS-1:0]             m_axis_tlast;
  axis_user_out_t [         PORTS-1:0]             m_axis_tuser;
  logic           [PIPE_EN_COPIES-1:0]             egress_pipe_en;
  beat_t          [         PORTS-1:0]             arrive_beat;
  axis_user_out_t [         PORTS-1:0]             arrive_user;
  probe_t         [         PORTS-1:0]             out_probe;

  for (genvar port = 0; port < PORTS; port++) begin : g_drive
    logic [USER_OUT_W-1:0] out_user;

    assign arrive_beat[port] = probe_beat(arrive_probe[port]);
    assign arrive_user[port] = probe_user(arrive_probe[port]);
    assign out_user = m_axis_tuser[port];
    assign out_probe[port] = {
      out_user[USER_OUT_W-1],
      out_user[0],
      m_axis_tlast[port],
      m_axis_tkeep[port][KEEP_W-1],
      m_axis_tkeep[port][0],
      m_axis_tdata[port][DATA_W-1],
      m_axis_tdata[port][1],
      m_axis_tdata[port][0]
    };
  end

  pmap_egress u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .realigner_egress_valid(arrive),
      .realigner_egress_beat (arrive_beat),
      .realigner_egress_user (arrive_user),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tkeep          (m_axis_tkeep),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .egress_pipe_en        (egress_pipe_en)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // beats arrive only in enabled cycles
  always_comb begin
    assume (rst_n || (arrive == '0));
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (arrive[port]) begin
        assume (egress_pipe_en[0]);
      end
    end
  end

  // reference queue of the beats owed on each port
  count_t [PORTS-1:0]                  model_count_q;
  probe_t [PORTS-1:0][MODEL_DEPTH-1:0] model_entry_q;
  probe_t [PORTS-1:0][MODEL_DEPTH-1:0] model_view;
  count_t [PORTS-1:0]                  model_view_count;
  logic   [PORTS-1:0]                  handshake;

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned index = 0; index < MODEL_DEPTH; index++) begin
        if (count_t'(index) < model_count_q[port]) begin
          model_view[port][index] = model_entry_q[port][index];
        end else if ((count_t'(index) == model_count_q[port]) && arrive[port]) begin
          model_view[port][index] = arrive_probe[port];
        end else begin
          model_view[port][index] = '0;
        end
      end
      model_view_count[port] = model_count_q[port] + count_t'(arrive[port]);
      handshake[port] = m_axis_tvalid[port] && m_axis_tready[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      model_entry_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (handshake[port]) begin
          model_count_q[port] <= model_view_count[port] - 1'b1;
          for (int unsigned index = 0; index + 1 < MODEL_DEPTH; index++) begin
            model_entry_q[port][index] <= model_view[port][index+1];
          end
          model_entry_q[port][MODEL_DEPTH-1] <= '0;
        end else begin
          model_count_q[port] <= model_view_count[port];
          model_entry_q[port] <= model_view[port];
        end
      end
    end
  end

  // enable from the previous cycle's fill levels
  logic enable_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_expected_q <= 1'b1;
    end else begin
      enable_expected_q <= 1'b1;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (model_count_q[port] > count_t'(ENABLE_FILL_LIMIT)) begin
          enable_expected_q <= 1'b0;
        end
      end
    end
  end

  // previous cycle, for the stream rules
  logic   [PORTS-1:0] stalled_q;
  probe_t [PORTS-1:0] stalled_probe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q       <= '0;
      stalled_probe_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        stalled_q[port] <= m_axis_tvalid[port] && !m_axis_tready[port];
        stalled_probe_q[port] <= out_probe[port];
      end
    end
  end

  // checks
  always_comb begin
    if (rst_n) begin
      assert (egress_pipe_en == {PIPE_EN_COPIES{enable_expected_q}});
      for (int unsigned port = 0; port < PORTS; port++) begin
        assert (model_count_q[port] <= count_t'(SKID_DEPTH));
        assert (u_dut.skid_fill_q[port] == model_count_q[port]);
        assert (m_axis_tvalid[port] == (model_view_count[port] != '0));
        if (m_axis_tvalid[port]) begin
          assert (out_probe[port] == model_view[port][0]);
        end
        if (stalled_q[port]) begin
          assert (m_axis_tvalid[port]);
          assert (out_probe[port] == stalled_probe_q[port]);
        end
      end
    end
  end

  // skid correspondence, which closes the induction
  for (genvar port = 0; port < PORTS; port++) begin : g_link
    for (genvar index = 0; index < SKID_DEPTH; index++) begin : g_entry
      logic   [1:0] slot;
      probe_t       held;

      assign slot = u_dut.g_port[port].skid_head_q + 2'(index);
      assign held = {
        u_dut.g_port[port].skid_entry[slot].user[USER_OUT_W-1],
        u_dut.g_port[port].skid_entry[slot].user[0],
        u_dut.g_port[port].skid_entry[slot].beat.last,
        u_dut.g_port[port].skid_entry[slot].beat.keep[KEEP_W-1],
        u_dut.g_port[port].skid_entry[slot].beat.keep[0],
        u_dut.g_port[port].skid_entry[slot].beat.data[DATA_W-1],
        u_dut.g_port[port].skid_entry[slot].beat.data[1],
        u_dut.g_port[port].skid_entry[slot].beat.data[0]
      };

      always_comb begin
        if (rst_n && (count_t'(index) < model_count_q[port])) begin
          assert (held == model_entry_q[port][index]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (u_dut.g_port[port].skid_tail_q ==
                u_dut.g_port[port].skid_head_q + 2'(model_count_q[port]));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (model_count_q[0] == count_t'(ENABLE_FILL_LIMIT + 2) && stalled_q[1] && !egress_pipe_en[0]);
    end
  end

endmodule
