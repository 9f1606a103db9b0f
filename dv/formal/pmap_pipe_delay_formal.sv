module pmap_pipe_delay_formal #(
    parameter int unsigned STAGES = 4,
    parameter int unsigned WIDTH  = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_en,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             watch_pick
);

  localparam int unsigned AGE_W = $clog2(STAGES + 1);

  typedef logic [AGE_W-1:0] age_t;

  localparam age_t RELEASE_AGE = age_t'(STAGES);

  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  pmap_pipe_delay #(
      .STAGES(STAGES),
      .WIDTH (WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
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

  // enabled cycles since reset, saturating at the delay
  age_t lead_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_age_q <= '0;
    end else if (pipe_en && (lead_age_q != RELEASE_AGE)) begin
      lead_age_q <= lead_age_q + 1'b1;
    end
  end

  // one watched entry, picked at any enabled cycle
  logic             watch_active_q;
  age_t             watch_age_q;
  logic             watch_valid_q;
  logic [WIDTH-1:0] watch_data_q;
  logic             watch_release;

  assign watch_release = watch_active_q && (watch_age_q == RELEASE_AGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active_q <= 1'b0;
      watch_age_q    <= '0;
      watch_valid_q  <= 1'b0;
      watch_data_q   <= '0;
    end else if (pipe_en) begin
      if (watch_release) begin
        watch_active_q <= 1'b0;
      end else if (watch_active_q) begin
        watch_age_q <= watch_age_q + 1'b1;
      end else if (watch_pick) begin
        watch_active_q <= 1'b1;
        watch_age_q    <= age_t'(1);
        watch_valid_q  <= in_valid;
        watch_data_q   <= in_data;
      end
    end
  end

  // previous cycle, for the frozen output
  logic             frozen_q;
  logic             held_valid_q;
  logic [WIDTH-1:0] held_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q     <= 1'b0;
      held_valid_q <= 1'b0;
      held_data_q  <= '0;
    end else begin
      frozen_q     <= !pipe_en;
      held_valid_q <= out_valid;
      held_data_q  <= out_data;
    end
  end

  // release checks
  always_comb begin
    if (rst_n) begin
      if (pipe_en && (lead_age_q != RELEASE_AGE)) begin
        assert (!out_valid);
      end
      if (pipe_en && watch_release) begin
        assert (out_valid == watch_valid_q);
        if (watch_valid_q) begin
          assert (out_data == watch_data_q);
        end
      end
      if (frozen_q) begin
        assert (out_valid == held_valid_q);
        if (held_valid_q) begin
          assert (out_data == held_data_q);
        end
      end
      assert (!watch_active_q || (watch_age_q != '0));
    end
  end

  // stage correspondence, which closes the induction
  always_comb begin
    if (rst_n) begin
      assert (lead_age_q <= RELEASE_AGE);
      assert (watch_age_q <= RELEASE_AGE);
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        if (age_t'(stage) >= lead_age_q) begin
          assert (!u_dut.valid_q[stage]);
        end
        if (watch_active_q && (watch_age_q == age_t'(stage + 1))) begin
          assert (u_dut.valid_q[stage] == watch_valid_q);
          if (watch_valid_q) begin
            assert (u_dut.data_q[stage] == watch_data_q);
          end
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (pipe_en && watch_release && watch_valid_q && frozen_q);
    end
  end

endmodule
