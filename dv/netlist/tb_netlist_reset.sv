`timescale 1ns / 1ps

module tb_netlist_reset;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;
  int   failures = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  `include "netlist_ports.svh"

  bit reported[CONTROL_OUTPUTS];

  function automatic void check_output(input string phase, input int index, input string name,
                                       input logic unknown);
    if (unknown) begin
      failures++;
      if (!reported[index]) begin
        $display("X %s %s, first in cycle %0d", name, phase, cycle);
        reported[index] = 1'b1;
      end
    end
  endfunction

  // Reset falls after time zero, because an asynchronous clear that is already low at
  // time zero gives the flop models no edge.
  initial begin
    rst_n = 1'bx;
    #1 rst_n = 1'b0;

    repeat (2) @(negedge clk);
    for (cycle = 3; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("in reset");
    end

    rst_n = 1'b1;
    for (cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("after reset");
    end

    if (failures != 0) begin
      $fatal(1, "FAIL netlist-reset %s: %0d unknown samples of control outputs", UNIT, failures);
    end
    $display(
        "PASS netlist-reset %s: %0d control outputs known in reset and for %0d cycles after it",
        UNIT, CONTROL_OUTPUTS, RUN_CYCLES);
    $finish;
  end

endmodule
