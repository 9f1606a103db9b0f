module pmap_ctx_engine_comp_pick #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned WAYS  = 2,
    parameter int unsigned LOADS = 32
) (
    input  logic                  clk,
    input  logic                  rst_n_sample,
    input  logic                  pipe_en,
    input  logic [      WAYS-1:0] pick_select_next,
    input  logic [WAYS*WIDTH-1:0] pick_ways,
    output logic [     WIDTH-1:0] pick_value
);

  localparam int unsigned COPIES = (WIDTH + LOADS - 1) / LOADS;

  // One register copy drives each slice of LOADS bits, so no select net fans out to the
  // whole vector. The keep attribute stops synthesis from merging the copies again. The
  // copies hold the complement, because a register elsewhere that holds the select itself
  // would otherwise be merged into one of them and hand it all its own loads.
  logic [COPIES-1:0][WAYS-1:0] select_copy_n;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    // cleared by the sampled reset, because the picks of S25 reach the state write pins
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n_sample) begin
        select_copy_n[copy] <= '1;
      end else if (pipe_en) begin
        select_copy_n[copy] <= ~pick_select_next;
      end
    end
  end

  // one-hot and-or per slice; no select leaves zero
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_slice
    localparam int unsigned LOW = copy * LOADS;
    localparam int unsigned SLICE_W = (WIDTH - LOW < LOADS) ? WIDTH - LOW : LOADS;

    always_comb begin
      pick_value[LOW+:SLICE_W] = '0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        pick_value[LOW+:SLICE_W] = pick_value[LOW+:SLICE_W] |
            ({SLICE_W{!select_copy_n[copy][way]}} & pick_ways[way*WIDTH+LOW+:SLICE_W]);
      end
    end
  end

endmodule
