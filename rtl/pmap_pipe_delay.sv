module pmap_pipe_delay #(
    parameter int unsigned STAGES = 1,
    parameter int unsigned WIDTH  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pipe_en,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][WIDTH-1:0] data_q;

  // valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (pipe_en) begin
      valid_q[0] <= in_valid;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  // data chain, qualified by the valid chain
  always_ff @(posedge clk) begin
    if (pipe_en) begin
      data_q[0] <= in_data;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        data_q[stage] <= data_q[stage-1];
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_data  = data_q[STAGES-1];

endmodule
