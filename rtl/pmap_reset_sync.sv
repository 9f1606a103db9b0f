module pmap_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic rst_n_sample
);

  if (STAGES < 2) begin : g_stage_check
    $error("pmap_reset_sync needs at least two stages");
  end

  logic [STAGES-1:0] sync_q;
  logic              sample_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[STAGES-1];

  // assertion sample
  // The root of the reset tree is sampled on every edge by a flop with no reset, so an
  // assertion is seen on the edge after it and never later than at any clear pin. It must
  // be placed next to the last synchronizer stage, ahead of the tree's buffers.
  always_ff @(posedge clk) begin
    sample_q <= sync_q[STAGES-1];
  end

  assign rst_n_sample = sample_q;

endmodule
