module pmap_pipe_delay_formal_checker #(
    parameter int unsigned STAGES = 1,
    parameter int unsigned WIDTH  = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_en,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

  localparam int unsigned HISTORY = STAGES + 1;
  localparam int unsigned SLOT_W = (HISTORY > 1) ? $clog2(HISTORY) : 1;

  typedef logic [SLOT_W-1:0] slot_t;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // inputs of the last STAGES + 1 enabled cycles, indexed by enabled cycle
  logic  [HISTORY-1:0]            history_valid_q;
  logic  [HISTORY-1:0][WIDTH-1:0] history_data_q;
  slot_t                          entry_slot_q;
  slot_t                          release_slot;
  logic                           expected_valid;
  logic  [  WIDTH-1:0]            expected_data;

  // The entry of STAGES enabled cycles ago sits one slot after this cycle's.
  // Slots not yet written since reset hold no entry.
  assign release_slot   = (32'(entry_slot_q) == HISTORY - 1) ? '0 : entry_slot_q + 1'b1;
  assign expected_valid = history_valid_q[release_slot];
  assign expected_data  = history_data_q[release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
      entry_slot_q    <= '0;
    end else if (pipe_en) begin
      history_valid_q[entry_slot_q] <= in_valid;
      entry_slot_q <= release_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      history_data_q[entry_slot_q] <= in_data;
    end
  end

  // release exactly STAGES enabled cycles after entry
  release_on_time :
  assert property (pipe_en |-> out_valid == expected_valid)
  else $error("pmap_pipe_delay: release valid %0d, expected %0d", out_valid, expected_valid);

  release_data :
  assert property (pipe_en && out_valid |-> out_data == expected_data)
  else $error("pmap_pipe_delay: released data differs from the entry STAGES enabled cycles back");

  release_frozen :
  assert property (!pipe_en |=> $stable(out_valid) && (!out_valid || $stable(out_data)))
  else $error("pmap_pipe_delay: output moved in a frozen cycle");

  release_cover :
  cover property (pipe_en && out_valid && $past(!pipe_en));

endmodule

bind pmap_pipe_delay pmap_pipe_delay_formal_checker #(
    .STAGES(STAGES),
    .WIDTH (WIDTH)
) u_pmap_pipe_delay_formal_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pipe_en  (pipe_en),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
