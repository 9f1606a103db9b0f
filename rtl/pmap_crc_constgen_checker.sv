module pmap_crc_constgen_checker
  import pmap_crc_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_bank_active,
    input logic       ctrl_crc_generate_start,
    input logic       crc_ctrl_generate_done,
    input logic [1:0] bank_write
);

  localparam int unsigned REMAINING_W = $clog2(CRC_GENERATE_CYCLES + 1);

  logic [REMAINING_W-1:0] remaining_q;
  logic                   target_q;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // cycles left in the run, counted from the start pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      target_q    <= 1'b0;
    end else if (ctrl_crc_generate_start) begin
      remaining_q <= REMAINING_W'(CRC_GENERATE_CYCLES);
      target_q    <= !ctrl_bank_active;
    end else if (remaining_q != '0) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  done_known :
  assert property (!$isunknown(crc_ctrl_generate_done))
  else $error("pmap_crc_constgen: done unknown");

  done_only_when_finished :
  assert property (crc_ctrl_generate_done == (remaining_q == '0))
  else
    $error(
        "pmap_crc_constgen: done %0b with %0d cycles of the run left",
        crc_ctrl_generate_done,
        remaining_q
    );

  start_when_idle :
  assert property (ctrl_crc_generate_start |-> crc_ctrl_generate_done)
  else $error("pmap_crc_constgen: start pulse while a run is in progress");

  writes_during_run :
  assert property ((remaining_q != '0) |-> (bank_write == (2'b01 << target_q)))
  else $error("pmap_crc_constgen: bank writes %b during a run for bank %0d", bank_write, target_q);

  no_writes_when_idle :
  assert property ((remaining_q == '0) |-> (bank_write == '0))
  else $error("pmap_crc_constgen: bank writes %b while idle", bank_write);

  active_bank_untouched :
  assert property (!bank_write[ctrl_bank_active])
  else $error("pmap_crc_constgen: write to active bank %0d", ctrl_bank_active);

endmodule

bind pmap_crc_constgen pmap_crc_constgen_checker u_pmap_crc_constgen_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_bank_active       (ctrl_bank_active),
    .ctrl_crc_generate_start(ctrl_crc_generate_start),
    .crc_ctrl_generate_done (crc_ctrl_generate_done),
    .bank_write             (bank_write)
);
