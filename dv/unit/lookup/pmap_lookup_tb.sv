module pmap_lookup_tb;
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
  import pmap_lookup_ref_pkg::*;
  import pmap_lookup_bench_pkg::*;

  // clock and reset, sampled by the bench at every edge
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic pipe_en;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // lookup and time base
  pkt_ctrl_t                                            parser_class_ctrl_s12;
  phv_t                                                 parser_class_phv_s12;
  maint_t                                               parser_class_maint_s12;
  pkt_ctrl_t                                            class_lookup_ctrl_s15;
  phv_t                                                 class_lookup_phv_s15;
  maint_t                                               class_lookup_maint_s15;
  lookup_decomp_length_t                                decomp_lookup_length_s15;
  logic                                                 crc_lookup_ir_fail_s19;
  profile_raw_t          [           1:0][PROFILES-1:0] ctrl_profile_table;
  epoch_t                                               timebase_epoch;
  epoch_t                                               lookup_epoch;
  int unsigned                                          epoch_offset;
  logic                  [LOCATION_W-1:0]               timebase_sweep_ptr;
  logic                                                 timebase_stash_visit_valid;
  logic                  [   STASH_W-1:0]               timebase_stash_visit_index;
  logic                                                 timebase_lookup_visit_valid;
  logic                  [LOCATION_W-1:0]               timebase_lookup_visit_location;
  logic                  [     EPOCH_W:0]               timebase_lookup_visit_entry;
  logic                                                 timebase_lookup_clear_valid;
  logic                  [  BUCKET_W-1:0]               timebase_lookup_clear_bucket;
  logic                                                 lookup_timebase_copy_wr_en;
  logic                  [LOCATION_W-1:0]               lookup_timebase_copy_wr_addr;
  sweep_copy_words_t                                    lookup_timebase_copy_wr_data;
  logic                                                 lookup_timebase_invalidate_valid;
  maint_t                                               lookup_timebase_invalidate;
  logic                                                 timebase_lookup_invalidate_ready;
  logic                                                 timebase_ingress_maint_valid;
  maint_t                                               timebase_ingress_maint;
  logic                                                 ingress_timebase_maint_ready;
  logic                                                 timebase_init_done;
  pkt_ctrl_t                                            lookup_ctx_ctrl_s20;
  phv_t                                                 lookup_ctx_phv_s20;
  maint_t                                               lookup_ctx_maint_s20;
  lookup_result_t                                       lookup_ctx_result_s20;
  logic                                                 lookup_decomp_bank_s20;
  lookup_result_t                                       lookup_decomp_result_s20;
  logic                                                 lookup_ctrl_learn_valid;
  logic                                                 lookup_ctrl_learn_port;
  logic                                                 lookup_ctrl_no_room_valid;
  logic                                                 lookup_ctrl_table_timeout_valid;
  logic                                                 lookup_ctrl_stash_timeout_valid;
  maint_result_t                                        lookup_ctrl_maint_result;
  global_count_mask_t                                   lookup_ctrl_fb_count;

  pmap_lookup u_dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .parser_class_ctrl_s12           (parser_class_ctrl_s12),
      .parser_class_phv_s12            (parser_class_phv_s12),
      .parser_class_maint_s12          (parser_class_maint_s12),
      .class_lookup_ctrl_s15           (class_lookup_ctrl_s15),
      .class_lookup_phv_s15            (class_lookup_phv_s15),
      .class_lookup_maint_s15          (class_lookup_maint_s15),
      .decomp_lookup_length_s15        (decomp_lookup_length_s15),
      .compress_lookup_fit_s15         (1'b1),
      .crc_lookup_ir_fail_s19          (crc_lookup_ir_fail_s19),
      .ctrl_profile_table              (ctrl_profile_table),
      .timebase_epoch                  (lookup_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
      .lookup_timebase_copy_wr_addr    (lookup_timebase_copy_wr_addr),
      .lookup_timebase_copy_wr_data    (lookup_timebase_copy_wr_data),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .lookup_ctx_ctrl_s20             (lookup_ctx_ctrl_s20),
      .lookup_ctx_phv_s20              (lookup_ctx_phv_s20),
      .lookup_ctx_maint_s20            (lookup_ctx_maint_s20),
      .lookup_ctx_result_s20           (lookup_ctx_result_s20),
      .lookup_decomp_bank_s20          (lookup_decomp_bank_s20),
      .lookup_decomp_result_s20        (lookup_decomp_result_s20),
      .lookup_ctrl_learn_valid         (lookup_ctrl_learn_valid),
      .lookup_ctrl_learn_port          (lookup_ctrl_learn_port),
      .lookup_ctrl_no_room_valid       (lookup_ctrl_no_room_valid),
      .lookup_ctrl_table_timeout_valid (lookup_ctrl_table_timeout_valid),
      .lookup_ctrl_stash_timeout_valid (lookup_ctrl_stash_timeout_valid),
      .lookup_ctrl_maint_result        (lookup_ctrl_maint_result),
      .lookup_ctrl_fb_count            (lookup_ctrl_fb_count)
  );

  pmap_timebase u_timebase (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .timebase_epoch                  (timebase_epoch),
      .timebase_sweep_ptr              (timebase_sweep_ptr),
      .timebase_stash_visit_valid      (timebase_stash_visit_valid),
      .timebase_stash_visit_index      (timebase_stash_visit_index),
      .lookup_timebase_copy_wr_en      (lookup_timebase_copy_wr_en),
      .lookup_timebase_copy_wr_addr    (lookup_timebase_copy_wr_addr),
      .lookup_timebase_copy_wr_data    (lookup_timebase_copy_wr_data),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .timebase_ingress_maint_valid    (timebase_ingress_maint_valid),
      .timebase_ingress_maint          (timebase_ingress_maint),
      .ingress_timebase_maint_ready    (ingress_timebase_maint_ready),
      .timebase_lookup_clear_valid     (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket    (timebase_lookup_clear_bucket),
      .timebase_init_done              (timebase_init_done)
  );

  // The lookup can see the epoch moved by a fixed offset, so a short run
  // crosses the wrap of a wide epoch.
  assign lookup_epoch = timebase_epoch + epoch_t'(epoch_offset);

  // the sweep-copy word of the way being written
  logic [WAY_W-1:0] copy_way;

  assign copy_way = lookup_timebase_copy_wr_addr[LOCATION_W-1-:WAY_W];

  lookup_bench    bench;
  int unsigned    cycle_count;
  logic           invalidate_turn;

  // The decision is checked against the model at S19, inside the lookup. The S20 outputs
  // must then carry the decision of the last enabled edge, to both consumers.
  logic           decided_known = 1'b0;
  pkt_ctrl_t      decided_ctrl;
  phv_t           decided_phv;
  maint_t         decided_maint;
  lookup_result_t decided_result;

  // A reset low from time zero gives the flops no edge before the first clock, so the reset
  // values are checked from the second edge on.
  function automatic void check_outputs_s20();
    if (!rst_n) begin
      if ((cycle_count > 1) &&
          ((lookup_ctx_ctrl_s20 !== '0) || (lookup_ctx_maint_s20 !== '0) ||
           (lookup_ctx_result_s20 !== '0) || (lookup_decomp_bank_s20 !== 1'b0) ||
           (lookup_decomp_result_s20 !== '0))) begin
        bench.report_error("S20 outputs not cleared in reset");
      end
      return;
    end
    if (!decided_known) begin
      return;
    end
    if ((lookup_ctx_ctrl_s20 !== decided_ctrl) || (lookup_ctx_phv_s20 !== decided_phv) ||
        (lookup_ctx_maint_s20 !== decided_maint) || (lookup_ctx_result_s20 !== decided_result)) begin
      bench.report_error("S20 outputs to the engine differ from the last decision");
    end
    if ((lookup_decomp_bank_s20 !== decided_ctrl.bank) ||
        (lookup_decomp_result_s20 !== decided_result)) begin
      bench.report_error("S20 outputs to the image differ from the last decision");
    end
  endfunction

  // stage inputs, registered from the bench at every edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    sample_t observed;
    cycle_count++;
    observed.rst_n               = rst_n;
    observed.pipe_en             = pipe_en;
    observed.init_done           = timebase_init_done;
    observed.epoch               = lookup_epoch;
    observed.bucket_s16          = u_dut.front_item_s16.bucket;
    observed.pointer             = timebase_sweep_ptr;
    observed.ctrl                = u_dut.decide_ctrl_s19;
    observed.phv                 = u_dut.front_phv_s19;
    observed.maint               = u_dut.front_maint_s19;
    observed.result              = u_dut.decide_result_s19;
    observed.write               = u_dut.inflight_write[0];
    observed.ram_wr_en           = u_dut.table_ram_wr_en;
    observed.ram_wr_addr         = u_dut.table_ram_wr_addr;
    observed.ram_wr_data         = u_dut.table_ram_wr_data;
    observed.clear_valid         = timebase_lookup_clear_valid;
    observed.copy_wr_en          = lookup_timebase_copy_wr_en;
    observed.copy_wr_addr        = lookup_timebase_copy_wr_addr;
    observed.copy_wr_data        = lookup_timebase_copy_wr_data[copy_way][0];
    observed.learn_valid         = lookup_ctrl_learn_valid;
    observed.learn_port          = lookup_ctrl_learn_port;
    observed.no_room_valid       = lookup_ctrl_no_room_valid;
    observed.table_timeout_valid = lookup_ctrl_table_timeout_valid;
    observed.stash_timeout_valid = lookup_ctrl_stash_timeout_valid;
    observed.maint_result        = lookup_ctrl_maint_result;
    observed.fb_count            = lookup_ctrl_fb_count;
    observed.invalidate_valid    = lookup_timebase_invalidate_valid;
    observed.invalidate          = lookup_timebase_invalidate;
    observed.invalidate_ready    = timebase_lookup_invalidate_ready;
    observed.maint_ready         = ingress_timebase_maint_ready;
    observed.queued              = timebase_ingress_maint;
    check_outputs_s20();
    bench.step(observed);
    if (!rst_n) begin
      decided_known = 1'b0;
    end else if (pipe_en) begin
      decided_known  = 1'b1;
      decided_ctrl   = observed.ctrl;
      decided_phv    = observed.phv;
      decided_maint  = observed.maint;
      decided_result = observed.result;
    end
    parser_class_ctrl_s12    <= bench.stage[S12].ctrl_s12;
    parser_class_phv_s12     <= bench.stage[S12].phv;
    parser_class_maint_s12   <= bench.stage[S12].maint;
    class_lookup_ctrl_s15    <= bench.stage[S15].ctrl_s15;
    class_lookup_phv_s15     <= bench.stage[S15].phv;
    class_lookup_maint_s15   <= bench.stage[S15].maint;
    decomp_lookup_length_s15 <= bench.stage[S15].decomp_length;
    crc_lookup_ir_fail_s19   <= bench.stage[S19].ir_fail;
    pipe_en                  <= bench.next_pipe_en;
    invalidate_turn          <= bench.next_invalidate_turn;
  end
  /* verilator lint_on BLKSEQ */

  assign ingress_timebase_maint_ready = pipe_en && invalidate_turn && timebase_ingress_maint_valid;

  initial begin
    longint unsigned seed;
    int unsigned     errors;
    int unsigned     cycles;
    int unsigned     reset_at;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = CYCLES;
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = RESET_AT;
    end
    bench = new();
    if (!$value$plusargs("epoch_offset=%d", epoch_offset)) begin
      epoch_offset = 0;
    end
    bench.epoch_offset = epoch_offset;
    void'($value$plusargs("enable=%d", bench.enable_percent));
    void'($value$plusargs("wraps=%d", bench.wraps_needed));
    void'($value$plusargs("maint_frame=%d", bench.maint_frame));
    bench.start(seed);
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        ctrl_profile_table[bank][profile] = bench.table_raw[bank][profile];
      end
    end
    rst_n = 1'b0;

    // reset, traffic, a reset with the pipeline full, traffic again
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (cycle_count >= reset_at);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (cycle_count >= cycles);
    errors = bench.finish();
    if (errors != 0) begin
      $fatal(1, "lookup testbench found %0d errors", errors);
    end
    $finish;
  end

endmodule
