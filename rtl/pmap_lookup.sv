module pmap_lookup
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 pipe_en,
    input  pkt_ctrl_t                                            parser_class_ctrl_s12,
    input  phv_t                                                 parser_class_phv_s12,
    input  maint_t                                               parser_class_maint_s12,
    input  pkt_ctrl_t                                            class_lookup_ctrl_s15,
    input  phv_t                                                 class_lookup_phv_s15,
    input  maint_t                                               class_lookup_maint_s15,
    input  lookup_decomp_length_t                                decomp_lookup_length_s15,
    input  logic                                                 compress_lookup_fit_s15,
    input  logic                                                 crc_lookup_ir_fail_s19,
    input  profile_raw_t          [           1:0][PROFILES-1:0] ctrl_profile_table,
    input  epoch_t                                               timebase_epoch,
    input  logic                  [LOCATION_W-1:0]               timebase_sweep_ptr,
    input  logic                                                 timebase_stash_visit_valid,
    input  logic                  [   STASH_W-1:0]               timebase_stash_visit_index,
    input  logic                                                 timebase_lookup_visit_valid,
    input  logic                  [LOCATION_W-1:0]               timebase_lookup_visit_location,
    input  logic                  [     EPOCH_W:0]               timebase_lookup_visit_entry,
    input  logic                                                 timebase_lookup_clear_valid,
    input  logic                  [  BUCKET_W-1:0]               timebase_lookup_clear_bucket,
    output logic                                                 lookup_timebase_copy_wr_en,
    output logic                  [LOCATION_W-1:0]               lookup_timebase_copy_wr_addr,
    output sweep_copy_words_t                                    lookup_timebase_copy_wr_data,
    output logic                                                 lookup_timebase_invalidate_valid,
    output maint_t                                               lookup_timebase_invalidate,
    input  logic                                                 timebase_lookup_invalidate_ready,
    output pkt_ctrl_t                                            lookup_ctx_ctrl_s20,
    output phv_t                                                 lookup_ctx_phv_s20,
    output maint_t                                               lookup_ctx_maint_s20,
    output lookup_result_t                                       lookup_ctx_result_s20,
    output logic                                                 lookup_decomp_bank_s20,
    output lookup_result_t                                       lookup_decomp_result_s20,
    output logic                                                 lookup_ctrl_learn_valid,
    output logic                                                 lookup_ctrl_learn_port,
    output logic                                                 lookup_ctrl_no_room_valid,
    output logic                                                 lookup_ctrl_table_timeout_valid,
    output logic                                                 lookup_ctrl_stash_timeout_valid,
    output maint_result_t                                        lookup_ctrl_maint_result,
    output global_count_mask_t                                   lookup_ctrl_fb_count
);

  localparam int unsigned NEWEST = 0;

  // S13 to S19 operation pipeline
  lookup_item_t front_item_s15;
  lookup_item_t front_item_s16;
  lookup_item_t front_item_s17;
  lookup_item_t front_item_s18;
  lookup_item_t front_item_s19;
  pkt_ctrl_t    front_ctrl_s19;
  phv_t         front_phv_s19;
  maint_t       front_maint_s19;

  pmap_lookup_front u_front (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_en                 (pipe_en),
      .parser_class_ctrl_s12   (parser_class_ctrl_s12),
      .parser_class_phv_s12    (parser_class_phv_s12),
      .parser_class_maint_s12  (parser_class_maint_s12),
      .class_lookup_ctrl_s15   (class_lookup_ctrl_s15),
      .class_lookup_phv_s15    (class_lookup_phv_s15),
      .class_lookup_maint_s15  (class_lookup_maint_s15),
      .ctrl_profile_table      (ctrl_profile_table),
      .decomp_lookup_length_s15(decomp_lookup_length_s15),
      .compress_lookup_fit_s15 (compress_lookup_fit_s15),
      .front_item_s15          (front_item_s15),
      .front_item_s16          (front_item_s16),
      .front_item_s17          (front_item_s17),
      .front_item_s18          (front_item_s18),
      .front_item_s19          (front_item_s19),
      .front_ctrl_s19          (front_ctrl_s19),
      .front_phv_s19           (front_phv_s19),
      .front_maint_s19         (front_maint_s19)
  );

  // in-flight table: writes at S20, S21 and S22
  logic          [INFLIGHT_DEPTH-1:0] inflight_valid;
  lookup_write_t [INFLIGHT_DEPTH-1:0] inflight_data;
  lookup_write_t [INFLIGHT_DEPTH-1:0] inflight_write;
  lookup_write_t                      decide_write_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid <= '0;
    end else if (pipe_en) begin
      inflight_valid <= {inflight_valid[INFLIGHT_DEPTH-2:0], decide_write_s19.valid};
    end
  end

  // The data are reset, and a cycle without a decision stores a zero word, so
  // the newest word is zero throughout the clear pass and also serves as the
  // clear data of the key-table write port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_data <= '0;
    end else if (pipe_en) begin
      inflight_data[NEWEST] <= decide_write_s19;
      for (int unsigned depth = 1; depth < INFLIGHT_DEPTH; depth++) begin
        inflight_data[depth] <= inflight_data[depth-1];
      end
    end
  end

  always_comb begin
    for (int unsigned depth = 0; depth < INFLIGHT_DEPTH; depth++) begin
      inflight_write[depth]       = inflight_data[depth];
      inflight_write[depth].valid = inflight_valid[depth];
    end
  end

  // sweep copy follows every key-table write, with its own word copies
  assign lookup_timebase_copy_wr_en = pipe_en && inflight_write[NEWEST].valid &&
      !inflight_write[NEWEST].location.stash;
  assign lookup_timebase_copy_wr_addr = {
    inflight_write[NEWEST].location.way, inflight_write[NEWEST].location.bucket
  };

  for (genvar way = 0; way < WAYS; way++) begin : g_sweep_way
    for (genvar copy = 0; copy < WAY_WORD_COPIES; copy++) begin : g_sweep_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lookup_timebase_copy_wr_data[way][copy] <= '0;
        end else if (pipe_en) begin
          lookup_timebase_copy_wr_data[way][copy] <= {
            decide_write_s19.word.valid, decide_write_s19.word.expiry
          };
        end
      end
    end
  end

  // S17 checks for the next stage: the key of the operation deciding now
  // against the key of the operation two behind it, and the format and length
  // checks of every profile a hit can name
  logic                newest_match_s18;
  lookup_verdict_set_t context_verdict_set_s17;
  lookup_verdict_set_t context_verdict_set_s18;

  pmap_lookup_context u_context (
      .ctrl_profile_table (ctrl_profile_table),
      .bank               (front_item_s17.bank),
      .decomp_length      (front_item_s17.decomp_length),
      .context_verdict_set(context_verdict_set_s17)
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      newest_match_s18 <= key_match(
          front_item_s19.probe, front_item_s17.probe, front_item_s17.key_class
      );
      context_verdict_set_s18 <= context_verdict_set_s17;
    end
  end

  // S18 copies of the epoch, one for the table and one for the stash
  // The time base moves its epoch only in enabled cycles, so a copy loaded in
  // every enabled cycle with the epoch after the edge always equals it.
  localparam logic [LOCATION_W-1:0] LAST_LOCATION = LOCATION_W'(TABLE_LOCATIONS - 1);

  logic   sweep_step;
  logic   sweep_wrap;
  epoch_t epoch_next;
  epoch_t time_table_epoch_s18;
  epoch_t time_stash_epoch_s18;
  epoch_t time_epoch_s19;

  assign sweep_step = !timebase_lookup_clear_valid;
  assign sweep_wrap = (timebase_sweep_ptr == LAST_LOCATION);
  assign epoch_next = timebase_epoch + epoch_t'(sweep_step && sweep_wrap);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_table_epoch_s18 <= '0;
    end else if (pipe_en) begin
      time_table_epoch_s18 <= epoch_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_stash_epoch_s18 <= '0;
    end else if (pipe_en) begin
      time_stash_epoch_s18 <= epoch_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_epoch_s19 <= '0;
    end else if (pipe_en) begin
      time_epoch_s19 <= epoch_next;
    end
  end

  // key table
  logic              [ WAYS-1:0] table_ram_wr_en;
  bucket_t                       table_ram_wr_addr;
  lookup_word_t                  table_ram_wr_data;
  lookup_word_t      [ WAYS-1:0] table_overlay_word_s18;
  lookup_candidate_t [ WAYS-1:0] table_decide_candidate_s19;
  logic                          table_decide_found_s19;
  logic              [WAY_W-1:0] table_decide_way_s19;
  lookup_word_t                  table_decide_word_s19;
  lookup_context_t               table_decide_context_s19;

  pmap_lookup_table u_table (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pipe_en                      (pipe_en),
      .timebase_lookup_clear_valid  (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket (timebase_lookup_clear_bucket),
      .time_table_epoch_s18         (time_table_epoch_s18),
      .ctrl_profile_table           (ctrl_profile_table),
      .front_item_s15               (front_item_s15),
      .front_item_s17               (front_item_s17),
      .front_item_s18               (front_item_s18),
      .front_item_s19               (front_item_s19),
      .inflight_write               (inflight_write),
      .decide_table_write_s19       (decide_write_s19),
      .newest_table_match_s18       (newest_match_s18),
      .context_table_verdict_set_s18(context_verdict_set_s18),
      .table_ram_wr_en              (table_ram_wr_en),
      .table_ram_wr_addr            (table_ram_wr_addr),
      .table_ram_wr_data            (table_ram_wr_data),
      .table_overlay_word_s18       (table_overlay_word_s18),
      .table_decide_candidate_s19   (table_decide_candidate_s19),
      .table_decide_found_s19       (table_decide_found_s19),
      .table_decide_way_s19         (table_decide_way_s19),
      .table_decide_word_s19        (table_decide_word_s19),
      .table_decide_context_s19     (table_decide_context_s19)
  );

  // stash
  lookup_candidate_t [STASH_DEPTH-1:0] stash_decide_candidate_s19;
  logic                                stash_decide_found_s19;
  logic              [    STASH_W-1:0] stash_decide_index_s19;
  lookup_word_t                        stash_decide_word_s19;
  lookup_context_t                     stash_decide_context_s19;
  logic                                stash_sweep_visit_valid;
  logic              [    STASH_W-1:0] stash_sweep_visit_index;
  epoch_t                              stash_sweep_visit_epoch;
  lookup_word_t                        stash_sweep_visit_word;

  pmap_lookup_stash u_stash (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pipe_en                      (pipe_en),
      .timebase_epoch               (timebase_epoch),
      .time_stash_epoch_s18         (time_stash_epoch_s18),
      .timebase_lookup_clear_valid  (timebase_lookup_clear_valid),
      .timebase_lookup_clear_bucket (timebase_lookup_clear_bucket),
      .timebase_stash_visit_valid   (timebase_stash_visit_valid),
      .timebase_stash_visit_index   (timebase_stash_visit_index),
      .ctrl_profile_table           (ctrl_profile_table),
      .front_item_s17               (front_item_s17),
      .front_item_s18               (front_item_s18),
      .decide_stash_write_s19       (decide_write_s19),
      .newest_stash_match_s18       (newest_match_s18),
      .context_stash_verdict_set_s18(context_verdict_set_s18),
      .stash_decide_candidate_s19   (stash_decide_candidate_s19),
      .stash_decide_found_s19       (stash_decide_found_s19),
      .stash_decide_index_s19       (stash_decide_index_s19),
      .stash_decide_word_s19        (stash_decide_word_s19),
      .stash_decide_context_s19     (stash_decide_context_s19),
      .stash_sweep_visit_valid      (stash_sweep_visit_valid),
      .stash_sweep_visit_index      (stash_sweep_visit_index),
      .stash_sweep_visit_epoch      (stash_sweep_visit_epoch),
      .stash_sweep_visit_word       (stash_sweep_visit_word)
  );

  // S18 view of the operation ahead, whose write is forwarded at S19
  logic            [WAYS-1:0] same_bucket_s18;
  logic                       key_equal_s18;
  lookup_context_t            ahead_context_s18;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      same_bucket_s18[way] = (front_item_s18.bucket[way] == front_item_s19.bucket[way]);
    end
  end

  assign key_equal_s18 = key_match(
      front_item_s19.probe, front_item_s18.probe, front_item_s18.key_class
  );

  assign ahead_context_s18 = context_of(
      context_verdict_set_s18,
      ctrl_profile_table[front_item_s18.bank],
      front_item_s19.probe.profile,
      front_item_s19.probe.kind,
      front_item_s19.probe.ipv6,
      front_item_s19.probe.checksum_present
  );

  logic            [WAYS-1:0] ahead_same_bucket_s19;
  logic                       ahead_key_equal_s19;
  lookup_context_t            ahead_context_s19;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      ahead_same_bucket_s19 <= same_bucket_s18;
      ahead_key_equal_s19   <= key_equal_s18;
      ahead_context_s19     <= ahead_context_s18;
    end
  end

  // sweep positions of the S19 cycle
  // The positions the pointer will have passed after an enabled edge are formed
  // here and registered beside the epoch copy, so the decision reads no time
  // base port.
  localparam int unsigned STASH_SHIFT = $clog2(STASH_STRIDE);

  typedef logic [LOCATION_W-1:0] position_t;

  logic [       WAYS-1:0] way_passed_s18;
  logic [STASH_DEPTH-1:0] stash_passed_s18;
  logic [       WAYS-1:0] ahead_passed_s18;
  logic                   time_stepped_s19;
  logic [       WAYS-1:0] time_way_passed_s19;
  logic [STASH_DEPTH-1:0] time_stash_passed_s19;
  logic [       WAYS-1:0] time_ahead_passed_s19;

  function automatic logic passed_next(input position_t position);
    if (sweep_step) begin
      return !sweep_wrap && (position <= timebase_sweep_ptr);
    end
    return position < timebase_sweep_ptr;
  endfunction

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_passed_s18[way]   = passed_next(position_t'({WAY_W'(way), front_item_s18.bucket[way]}));
      ahead_passed_s18[way] = passed_next(position_t'({WAY_W'(way), front_item_s19.bucket[way]}));
    end
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      stash_passed_s18[index] = passed_next(position_t'(index << STASH_SHIFT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_stepped_s19      <= 1'b0;
      time_way_passed_s19   <= '0;
      time_stash_passed_s19 <= '0;
      time_ahead_passed_s19 <= '0;
    end else if (pipe_en) begin
      time_stepped_s19      <= sweep_step && sweep_wrap;
      time_way_passed_s19   <= way_passed_s18;
      time_stash_passed_s19 <= stash_passed_s18;
      time_ahead_passed_s19 <= ahead_passed_s18;
    end
  end

  // S19 decision
  logic               [       WAYS-1:0] decide_live_way_s19;
  logic               [STASH_DEPTH-1:0] decide_live_stash_s19;
  logic                                 decide_first_agrees_s19;
  logic                                 decide_ahead_timed_out_s19;
  lookup_event_t                        decide_event_s19;
  maint_result_t                        decide_maint_result_s19;
  lookup_result_t                       decide_result_s19;
  pkt_ctrl_t                            decide_ctrl_s19;
  global_count_mask_t                   decide_fb_count_s19;

  pmap_lookup_decide u_decide (
      .time_decide_epoch_s19       (time_epoch_s19),
      .time_decide_stepped_s19     (time_stepped_s19),
      .time_decide_way_passed_s19  (time_way_passed_s19),
      .time_decide_stash_passed_s19(time_stash_passed_s19),
      .time_decide_ahead_passed_s19(time_ahead_passed_s19),
      .front_item_s19              (front_item_s19),
      .front_ctrl_s19              (front_ctrl_s19),
      .crc_lookup_ir_fail_s19      (crc_lookup_ir_fail_s19),
      .ahead_decide_same_bucket_s19(ahead_same_bucket_s19),
      .ahead_decide_key_equal_s19  (ahead_key_equal_s19),
      .ahead_decide_context_s19    (ahead_context_s19),
      .table_decide_candidate_s19  (table_decide_candidate_s19),
      .table_decide_found_s19      (table_decide_found_s19),
      .table_decide_way_s19        (table_decide_way_s19),
      .table_decide_word_s19       (table_decide_word_s19),
      .table_decide_context_s19    (table_decide_context_s19),
      .stash_decide_candidate_s19  (stash_decide_candidate_s19),
      .stash_decide_found_s19      (stash_decide_found_s19),
      .stash_decide_index_s19      (stash_decide_index_s19),
      .stash_decide_word_s19       (stash_decide_word_s19),
      .stash_decide_context_s19    (stash_decide_context_s19),
      .inflight_decide_write_s19   (inflight_write[NEWEST]),
      .decide_live_way_s19         (decide_live_way_s19),
      .decide_live_stash_s19       (decide_live_stash_s19),
      .decide_first_agrees_s19     (decide_first_agrees_s19),
      .decide_ahead_timed_out_s19  (decide_ahead_timed_out_s19),
      .decide_result_s19           (decide_result_s19),
      .decide_ctrl_s19             (decide_ctrl_s19),
      .decide_write_s19            (decide_write_s19),
      .decide_event_s19            (decide_event_s19),
      .decide_maint_result_s19     (decide_maint_result_s19),
      .decide_fb_count_s19         (decide_fb_count_s19)
  );

  // S20 outputs to the engine and the image
  // The decision leaves through registers of its own per consumer, because it
  // settles late in the cycle behind the IR verdict input.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ctx_ctrl_s20   <= '0;
      lookup_ctx_maint_s20  <= '0;
      lookup_ctx_result_s20 <= '0;
    end else if (pipe_en) begin
      lookup_ctx_ctrl_s20   <= decide_ctrl_s19;
      lookup_ctx_maint_s20  <= front_maint_s19;
      lookup_ctx_result_s20 <= decide_result_s19;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_decomp_bank_s20   <= 1'b0;
      lookup_decomp_result_s20 <= '0;
    end else if (pipe_en) begin
      lookup_decomp_bank_s20   <= decide_ctrl_s19.bank;
      lookup_decomp_result_s20 <= decide_result_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_ctx_phv_s20 <= front_phv_s19;
    end
  end

  // counter events one stage after the decision
  lookup_event_t event_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s20 <= '0;
    end else if (pipe_en) begin
      event_s20 <= decide_event_s19;
    end
  end

  assign lookup_ctrl_learn_valid = event_s20.learn;
  assign lookup_ctrl_learn_port = event_s20.port;
  assign lookup_ctrl_no_room_valid = event_s20.no_room;

  // The result valid is a one-cycle pulse after an enabled decision cycle, so a
  // stall after the decision does not delay the finish of the operation.
  maint_result_t maint_result_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_result_s20.valid <= 1'b0;
    end else begin
      maint_result_s20.valid <= pipe_en && decide_maint_result_s19.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_result_s20.placed  <= 1'b0;
      maint_result_s20.present <= 1'b0;
      maint_result_s20.ctx_id  <= '0;
    end else if (pipe_en) begin
      maint_result_s20.placed  <= decide_maint_result_s19.placed;
      maint_result_s20.present <= decide_maint_result_s19.present;
      maint_result_s20.ctx_id  <= decide_maint_result_s19.ctx_id;
    end
  end

  assign lookup_ctrl_maint_result = maint_result_s20;

  // feedback ignore counts
  // Like the result valid, the mask is a one-cycle pulse after an enabled
  // decision, because the control plane adds it in frozen cycles too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ctrl_fb_count <= '0;
    end else begin
      lookup_ctrl_fb_count <= pipe_en ? decide_fb_count_s19 : '0;
    end
  end

  // sweep visits and invalidates
  pmap_lookup_sweep u_sweep (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_en                         (pipe_en),
      .timebase_epoch                  (timebase_epoch),
      .timebase_lookup_visit_valid     (timebase_lookup_visit_valid),
      .timebase_lookup_visit_location  (timebase_lookup_visit_location),
      .timebase_lookup_visit_entry     (timebase_lookup_visit_entry),
      .stash_sweep_visit_valid         (stash_sweep_visit_valid),
      .stash_sweep_visit_index         (stash_sweep_visit_index),
      .stash_sweep_visit_epoch         (stash_sweep_visit_epoch),
      .stash_sweep_visit_word          (stash_sweep_visit_word),
      .inflight_write                  (inflight_write),
      .front_sweep_op_s19              (front_item_s19.op),
      .front_sweep_ctx_id_s19          (front_maint_s19.ctx_id),
      .timebase_lookup_invalidate_ready(timebase_lookup_invalidate_ready),
      .lookup_timebase_invalidate_valid(lookup_timebase_invalidate_valid),
      .lookup_timebase_invalidate      (lookup_timebase_invalidate),
      .sweep_ctrl_table_timeout_valid  (lookup_ctrl_table_timeout_valid),
      .sweep_ctrl_stash_timeout_valid  (lookup_ctrl_stash_timeout_valid)
  );

endmodule
