module pmap_crc_lane_checker
  import pmap_crc_pkg::*;
#(
    parameter int unsigned STAGES = CRC_LANE_STAGES
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pipe_en,
    input logic                           request_valid,
    input logic                           request_bank,
    input crc_select_e                    request_select,
    input logic        [CRC_LENGTH_W-1:0] request_length,
    input logic        [    CRC_SETS-1:0] set_used,
    input logic                           result_valid,
    input crc_value_t                     result_value
);

  localparam int unsigned LAST = STAGES - 1;

  logic        [STAGES-1:0] valid_q;
  crc_select_e [STAGES-1:0] select_q;
  crc_select_e              result_select;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign result_select = select_q[LAST];

  // requests in flight, one entry per enabled cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (pipe_en) begin
      valid_q <= {valid_q[LAST-1:0], request_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      select_q[0] <= request_select;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        select_q[stage] <= select_q[stage-1];
      end
    end
  end

  request_known :
  assert property (request_valid |-> !$isunknown({request_bank, request_select, request_length}))
  else $error("pmap_crc_lane: request with unknown bank, select or length");

  select_in_range :
  assert property (request_valid |->
                   request_select inside {CRC_SELECT_3, CRC_SELECT_7, CRC_SELECT_8,
                                                         CRC_SELECT_32})
  else $error("pmap_crc_lane: width select %0d", request_select);

  length_in_range :
  assert property (request_valid |-> (request_length <= CRC_LENGTH_W'(CRC_IMAGE_BYTES)))
  else $error("pmap_crc_lane: image length %0d", request_length);

  one_set_used :
  assert property (request_valid |-> $onehot(set_used))
  else $error("pmap_crc_lane: constant sets %b in use", set_used);

  result_follows_request :
  assert property (result_valid == valid_q[LAST])
  else
    $error(
        "pmap_crc_lane: result valid %0b, request %0d enabled cycles ago valid %0b",
        result_valid,
        STAGES,
        valid_q[LAST]
    );

  result_within_width :
  assert property (result_valid |-> ((result_value >> CRC_WIDTH_BITS[result_select]) == '0))
  else
    $error(
        "pmap_crc_lane: result %h wider than CRC-%0d", result_value, CRC_WIDTH_BITS[result_select]
    );

endmodule

bind pmap_crc_lane pmap_crc_lane_checker #(
    .STAGES(STAGES)
) u_pmap_crc_lane_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_en       (pipe_en),
    .request_valid (requester_lane_request.valid),
    .request_bank  (requester_lane_request.bank),
    .request_select(requester_lane_request.select),
    .request_length(requester_lane_request.length),
    .set_used      (set_used),
    .result_valid  (lane_requester_result.valid),
    .result_value  (lane_requester_result.value)
);
