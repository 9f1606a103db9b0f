module pmap_compress_prepare_checker
  import pmap_compress_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 valid_s21,
    input logic [     TS_W-1:0] timestamp_s21,
    input logic [ STRIDE_W-1:0] divisor_s21,
    input logic [     TS_W-1:0] ts_scaled,
    input logic [RESIDUE_W-1:0] residue
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  divisor_nonzero :
  assert property (valid_s21 |-> (divisor_s21 != '0))
  else $error("pmap_compress_prepare: stride' of zero");

  // plain division, which only a checker may use
  quotient_exact :
  assert property (valid_s21 && (divisor_s21 != '0) |->
                   (ts_scaled == timestamp_s21 / TS_W'(divisor_s21)) &&
                   (TS_W'(residue) == timestamp_s21 % TS_W'(divisor_s21)))
  else
    $error(
        "pmap_compress_prepare: %0d / %0d gave %0d remainder %0d",
        timestamp_s21,
        divisor_s21,
        ts_scaled,
        residue
    );

endmodule

bind pmap_compress_prepare pmap_compress_prepare_checker u_pmap_compress_prepare_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_s21    (valid_s21),
    .timestamp_s21(slot_s21.timestamp),
    .divisor_s21  (slot_s21.divisor),
    .ts_scaled    (side_next_s21.prep.ts_scaled),
    .residue      (side_next_s21.prep.residue)
);
