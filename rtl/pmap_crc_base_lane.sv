module pmap_crc_base_lane
  import pmap_crc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pipe_en,
    input  crc_constants_t [1:0] constgen_lane_constants,
    input  crc_request_t         requester_lane_request,
    output crc_result_t          lane_requester_result
);

  // The lane is a synthesis partition that takes no parameter from its parent, so the two-stage
  // setting is fixed in this module of its own rather than on an instance in pmap_crc.
  pmap_crc_lane #(
      .STAGES(CRC_BASE_LANE_STAGES)
  ) u_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .constgen_lane_constants(constgen_lane_constants),
      .requester_lane_request (requester_lane_request),
      .lane_requester_result  (lane_requester_result)
  );

endmodule
