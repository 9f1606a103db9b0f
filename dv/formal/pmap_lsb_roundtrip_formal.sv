module pmap_lsb_roundtrip_formal
  import pmap_format_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  master,
    input logic                  block_used,
    input logic [          15:0] sn_current_low,
    input logic [          15:0] sn_current_high,
    input logic [          15:0] sn_previous_low,
    input logic [          15:0] sn_previous_high,
    input logic [          31:0] ts_current_low,
    input logic [          31:0] ts_current_high,
    input logic [          31:0] ts_previous_low,
    input logic [          31:0] ts_previous_high,
    input logic [          15:0] sn_value,
    input logic [          31:0] ts_value,
    input logic [          15:0] ip_id,
    input logic [          15:0] sn_reference,
    input logic [          31:0] ts_reference,
    input logic [    K_SN_W-1:0] k_sn,
    input logic [OFFSET_P_W-1:0] p_sn,
    input logic [    K_TS_W-1:0] k_ts,
    input logic [OFFSET_P_W-1:0] p_ts,
    input logic                  carries_ip_id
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

  // A proof task may take one timestamp width, or every width the other tasks leave out. The
  // width is held where the checker judges it, because an induction step starts from any state.
`ifdef TS_WIDTH
  always_comb begin
    assume (u_checker.case_s24.k_ts == K_TS_W'(`TS_WIDTH));
  end
`endif

`ifdef TS_OTHER_WIDTHS
  always_comb begin
    assume (((u_checker.case_s24.k_ts == '0) || (u_checker.case_s24.k_ts > K_TS_W'(16))) &&
            (u_checker.case_s24.k_ts != K_TS_W'(32)));
  end
`endif

  // every input is free in every step, so each step starts a new case
  pmap_lsb_roundtrip_checker u_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .master          (master),
      .block_used      (block_used),
      .sn_current_low  (sn_current_low),
      .sn_current_high (sn_current_high),
      .sn_previous_low (sn_previous_low),
      .sn_previous_high(sn_previous_high),
      .ts_current_low  (ts_current_low),
      .ts_current_high (ts_current_high),
      .ts_previous_low (ts_previous_low),
      .ts_previous_high(ts_previous_high),
      .sn_value        (sn_value),
      .ts_value        (ts_value),
      .ip_id           (ip_id),
      .sn_reference    (sn_reference),
      .ts_reference    (ts_reference),
      .k_sn            (k_sn),
      .p_sn            (p_sn),
      .k_ts            (k_ts),
      .p_ts            (p_ts),
      .carries_ip_id   (carries_ip_id)
  );

endmodule
