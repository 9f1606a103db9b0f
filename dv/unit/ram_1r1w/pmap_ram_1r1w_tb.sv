module pmap_ram_1r1w_tb;

  localparam int unsigned SHAPES = 10;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MIN_EVENTS = 40;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  // payload buffer, header buffer, context state, key table, sweep copy (layout and full),
  // a 32x46 tiling, a shape that stays in flops, an odd depth and the full key table
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{
      64,
      64,
      1024,
      256,
      1024,
      16384,
      32,
      16,
      200,
      4096
  };
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{577, 1024, 256, 420, 17, 17, 150, 200, 70, 420};

  // address and write data copies, one group of banks each where the tiling has several
  localparam int unsigned SHAPE_COPIES[SHAPES] = '{1, 1, 4, 1, 1, 8, 1, 1, 3, 1};
  localparam int unsigned SHAPE_DATA_COPIES[SHAPES] = '{1, 1, 2, 1, 1, 4, 1, 1, 3, 1};

`ifdef PMAP_ASAP7_MACROS
  localparam string IMPLEMENTATION = "macro";
`else
  localparam string IMPLEMENTATION = "flop";
`endif

  logic                     clk;
  logic        [      63:0] seed;

  logic        [SHAPES-1:0] done;
  int unsigned              error_count    [SHAPES];
  int unsigned              checked_reads  [SHAPES];
  int unsigned              collision_reads[SHAPES];
  int unsigned              bypass_reads   [SHAPES];
  int unsigned              stalled_reads  [SHAPES];
  int unsigned              inflight_writes[SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    longint unsigned seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    seed = seed_value;
  end

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    pmap_ram_1r1w_bench #(
        .DEPTH(SHAPE_DEPTH[shape]),
        .WIDTH(SHAPE_WIDTH[shape]),
        .COPIES(SHAPE_COPIES[shape]),
        .DATA_COPIES(SHAPE_DATA_COPIES[shape]),
        .STREAM(shape),
        .CYCLES(CYCLES)
    ) u_bench (
        .clk            (clk),
        .seed           (seed),
        .done           (done[shape]),
        .error_count    (error_count[shape]),
        .checked_reads  (checked_reads[shape]),
        .collision_reads(collision_reads[shape]),
        .bypass_reads   (bypass_reads[shape]),
        .stalled_reads  (stalled_reads[shape]),
        .inflight_writes(inflight_writes[shape])
    );
  end

`ifdef PMAP_ASAP7_MACROS
  // every shape over 4,096 bits must be built from register-file models, one per tile
  function automatic int unsigned check_tiling(input int unsigned shape, output string summary);
    string prefix;
    int unsigned count;
    int unsigned tile_depth;
    int unsigned tile_width;
    int unsigned expected;
    prefix = $sformatf("pmap_ram_1r1w_tb.g_shape[%0d].u_bench.u_dut.", shape);
    count = 0;
    tile_depth = 0;
    tile_width = 0;
    foreach (pmap_regfile_model_pkg::instances[index]) begin
      if (pmap_regfile_model_pkg::instances[index].path.substr(0, prefix.len() - 1) == prefix) begin
        count++;
        tile_depth = pmap_regfile_model_pkg::instances[index].depth;
        tile_width = pmap_regfile_model_pkg::instances[index].width;
      end
    end
    if (SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape] <= 4096) begin
      summary = $sformatf("%0dx%0d:flops", SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
      return (count == 0) ? 0 : 1;
    end
    summary = $sformatf("%0dx%0d:%0dx%0dx%0d", SHAPE_DEPTH[shape], SHAPE_WIDTH[shape], count,
                        tile_depth, tile_width);
    if (count == 0) begin
      return 1;
    end
    expected = ((SHAPE_DEPTH[shape] + tile_depth - 1) / tile_depth) *
        ((SHAPE_WIDTH[shape] + tile_width - 1) / tile_width);
    return (count == expected) ? 0 : 1;
  endfunction
`endif

  initial begin
    int unsigned total_errors;
    int unsigned total_reads;
    int unsigned shape_failures;
    string tiling;
    string shape_summary;

    total_errors = 0;
    total_reads = 0;
    shape_failures = 0;
    tiling = "";

    #1;
`ifdef PMAP_ASAP7_MACROS
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      if (check_tiling(shape, shape_summary) != 0) begin
        $display("ram_1r1w: tiling check failed for %s", shape_summary);
        shape_failures++;
      end
      tiling = {tiling, " ", shape_summary};
    end
`endif

    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $display("ram_1r1w: timeout, done %b", done);
        shape_failures++;
      end
    join_any
    disable fork;

    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      shape_summary = $sformatf(
          "%0dx%0d reads %0d collisions %0d bypass %0d stalled %0d inflight %0d errors %0d",
          SHAPE_DEPTH[shape],
          SHAPE_WIDTH[shape],
          checked_reads[shape],
          collision_reads[shape],
          bypass_reads[shape],
          stalled_reads[shape],
          inflight_writes[shape],
          error_count[shape]
      );
      if ($test$plusargs("verbose")) begin
        $display("ram_1r1w: %s", shape_summary);
      end
      if (error_count[shape] != 0) begin
        $display("ram_1r1w: %s", shape_summary);
        shape_failures++;
      end else if (collision_reads[shape] < MIN_EVENTS || bypass_reads[shape] < MIN_EVENTS ||
                   stalled_reads[shape] < MIN_EVENTS || inflight_writes[shape] < MIN_EVENTS) begin
        $display("ram_1r1w: too few events, %s", shape_summary);
        shape_failures++;
      end
      total_errors += error_count[shape];
      total_reads += checked_reads[shape];
    end

    if (shape_failures == 0) begin
      $display("PASS ram_1r1w impl=%s seed=%0d shapes=%0d checked_reads=%0d errors=0%s",
               IMPLEMENTATION, seed, SHAPES, total_reads, tiling);
      $finish;
    end else begin
      $display("FAIL ram_1r1w impl=%s seed=%0d shapes=%0d failing=%0d errors=%0d%s",
               IMPLEMENTATION, seed, SHAPES, shape_failures, total_errors, tiling);
      $fatal(1, "ram_1r1w failed");
    end
  end

endmodule
