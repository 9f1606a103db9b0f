module pmap_lookup_table
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   pipe_en,
    input  logic                                                   timebase_lookup_clear_valid,
    input  bucket_t                                                timebase_lookup_clear_bucket,
    input  epoch_t                                                 time_table_epoch_s18,
    input  profile_raw_t        [               1:0][PROFILES-1:0] ctrl_profile_table,
    // each stage reads only the fields of the operation it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_item_t                                           front_item_s15,
    input  lookup_item_t                                           front_item_s17,
    input  lookup_item_t                                           front_item_s18,
    input  lookup_item_t                                           front_item_s19,
    /* verilator lint_on UNUSEDSIGNAL */
    // the newest entry comes from the table's own copy
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_write_t       [INFLIGHT_DEPTH-1:0]               inflight_write,
    input  lookup_write_t                                          decide_table_write_s19,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   newest_table_match_s18,
    input  lookup_verdict_set_t                                    context_table_verdict_set_s18,
    output logic                [          WAYS-1:0]               table_ram_wr_en,
    output bucket_t                                                table_ram_wr_addr,
    output lookup_word_t                                           table_ram_wr_data,
    output lookup_word_t        [          WAYS-1:0]               table_overlay_word_s18,
    output lookup_candidate_t   [          WAYS-1:0]               table_decide_candidate_s19,
    output logic                                                   table_decide_found_s19,
    output logic                [         WAY_W-1:0]               table_decide_way_s19,
    output lookup_word_t                                           table_decide_word_s19,
    output lookup_context_t                                        table_decide_context_s19
);

  localparam int unsigned NEWEST = 0;
  localparam bucket_t LAST_BUCKET = BUCKET_W'(BUCKETS - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_way(input lookup_write_t write, input int unsigned way,
                                      input bucket_t bucket);
    return write.valid && !write.location.stash &&
        (32'(write.location.way) == way) && (write.location.bucket == bucket);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // in-flight writes, the newest from the table's own copy for the S17 and S18 compares
  lookup_write_t                      newest_write;
  lookup_write_t [INFLIGHT_DEPTH-1:0] write_view;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_write <= '0;
    end else if (pipe_en) begin
      newest_write <= decide_table_write_s19;
    end
  end

  always_comb begin
    write_view         = inflight_write;
    write_view[NEWEST] = newest_write;
  end

  // key-table write port, registered per way and macro group
  // The write of the next enabled cycle is formed from the decision and the
  // clear pass, which advance only in enabled cycles. The word copies are zero
  // during the clear pass, because no operation decides a write then.
  logic                                                   clear_next;
  bucket_t                                                clear_bucket_next;

  logic    [WAYS-1:0]                                     decide_way_write;
  logic    [WAYS-1:0][WAY_ADDRESS_COPIES-1:0]             write_enable_q;
  bucket_t [WAYS-1:0][WAY_ADDRESS_COPIES-1:0]             write_bucket_q;
  logic    [WAYS-1:0][   WAY_WORD_COPIES-1:0][WORD_W-1:0] write_word_q;

  assign clear_next = timebase_lookup_clear_valid && (timebase_lookup_clear_bucket != LAST_BUCKET);
  assign clear_bucket_next = timebase_lookup_clear_bucket + 1'b1;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      decide_way_write[way] = decide_table_write_s19.valid &&
          !decide_table_write_s19.location.stash &&
          (32'(decide_table_write_s19.location.way) == way);
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_write_way
    for (genvar copy = 0; copy < WAY_ADDRESS_COPIES; copy++) begin : g_address_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_enable_q[way][copy] <= 1'b1;
          write_bucket_q[way][copy] <= '0;
        end else if (pipe_en) begin
          if (clear_next) begin
            write_enable_q[way][copy] <= 1'b1;
            write_bucket_q[way][copy] <= clear_bucket_next;
          end else begin
            write_enable_q[way][copy] <= decide_way_write[way];
            write_bucket_q[way][copy] <= decide_table_write_s19.location.bucket;
          end
        end
      end
    end

    for (genvar copy = 0; copy < WAY_WORD_COPIES; copy++) begin : g_word_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_word_q[way][copy] <= '0;
        end else if (pipe_en) begin
          write_word_q[way][copy] <= decide_table_write_s19.word;
        end
      end
    end
  end

  // key-table write as the first copies carry it
  always_comb begin
    table_ram_wr_addr = '0;
    table_ram_wr_data = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_ram_wr_en[way] = pipe_en && write_enable_q[way][0];
      if (table_ram_wr_en[way]) begin
        table_ram_wr_addr = write_bucket_q[way][0];
        table_ram_wr_data = write_word_q[way][0];
      end
    end
  end

  // read port, one read per way issued at S16 with data at S18
  logic    [WAYS-1:0][WAY_ADDRESS_COPIES-1:0] read_enable_q;
  bucket_t [WAYS-1:0][WAY_ADDRESS_COPIES-1:0] read_bucket_q;

  for (genvar way = 0; way < WAYS; way++) begin : g_read_way
    for (genvar copy = 0; copy < WAY_ADDRESS_COPIES; copy++) begin : g_address_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_enable_q[way][copy] <= 1'b0;
          read_bucket_q[way][copy] <= '0;
        end else if (pipe_en) begin
          read_enable_q[way][copy] <= (front_item_s15.op != OP_NONE);
          read_bucket_q[way][copy] <= front_item_s15.bucket[way];
        end
      end
    end
  end

  lookup_word_t [WAYS-1:0] ram_word_s18;

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [WAY_ADDRESS_COPIES-1:0] write_enable;

    assign write_enable = {WAY_ADDRESS_COPIES{pipe_en}} & write_enable_q[way];

    pmap_ram_1r1w #(
        .DEPTH      (BUCKETS),
        .WIDTH      (WORD_W),
        .COPIES     (WAY_ADDRESS_COPIES),
        .DATA_COPIES(WAY_WORD_COPIES)
    ) u_ram (
        .clk     (clk),
        .stage_en(pipe_en),
        .rd_en   (read_enable_q[way]),
        .rd_addr (read_bucket_q[way]),
        .rd_data (ram_word_s18[way]),
        .wr_en   (write_enable),
        .wr_addr (write_bucket_q[way]),
        .wr_data (write_word_q[way])
    );
  end

  // S17 compare against the in-flight writes the read will miss
  // The newest of them is decided at S19 in this cycle. Its word holds the key
  // of the operation that decided it whenever it is valid, so the key of that
  // operation stands in for it.
  logic [INFLIGHT_DEPTH-1:1]           older_match_s17;
  logic [INFLIGHT_DEPTH-1:1][WAYS-1:0] older_hit_s17;
  logic [          WAYS-1:0]           newest_same_bucket_s17;
  logic [INFLIGHT_DEPTH-1:1]           older_match_s18;
  logic [INFLIGHT_DEPTH-1:1][WAYS-1:0] older_hit_s18;
  logic [          WAYS-1:0]           newest_same_bucket_s18;

  always_comb begin
    for (int unsigned depth = 1; depth < INFLIGHT_DEPTH; depth++) begin
      older_match_s17[depth] =
          key_match(write_view[depth-1].word, front_item_s17.probe, front_item_s17.key_class);
      for (int unsigned way = 0; way < WAYS; way++) begin
        older_hit_s17[depth][way] =
            writes_way(write_view[depth-1], way, front_item_s17.bucket[way]);
      end
    end
    for (int unsigned way = 0; way < WAYS; way++) begin
      newest_same_bucket_s17[way] = (front_item_s19.bucket[way] == front_item_s17.bucket[way]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_hit_s18 <= '0;
    end else if (pipe_en) begin
      older_hit_s18 <= older_hit_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      older_match_s18        <= older_match_s17;
      newest_same_bucket_s18 <= newest_same_bucket_s17;
    end
  end

  // S18 compare of the ram words
  logic [WAYS-1:0] ram_match_s18;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      ram_match_s18[way] =
          key_match(ram_word_s18[way], front_item_s18.probe, front_item_s18.key_class);
    end
  end

  // S18 newest word per way, laid over the ram word
  signs_t [INFLIGHT_DEPTH-1:0] inflight_timed_out_s18;
  logic   [          WAYS-1:0] newest_hit_s18;

  always_comb begin
    for (int unsigned depth = 0; depth < INFLIGHT_DEPTH; depth++) begin
      inflight_timed_out_s18[depth] =
          timed_out_signs(time_table_epoch_s18, write_view[depth].word.expiry);
    end
    for (int unsigned way = 0; way < WAYS; way++) begin
      newest_hit_s18[way] = write_view[NEWEST].valid &&
          !write_view[NEWEST].location.stash &&
          (32'(write_view[NEWEST].location.way) == way) && newest_same_bucket_s18[way];
    end
  end

  lookup_candidate_t [WAYS-1:0] candidate_s18;
  lookup_context_t   [WAYS-1:0] way_context_s18;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_overlay_word_s18[way] = ram_word_s18[way];
      candidate_s18[way].valid = ram_word_s18[way].valid;
      candidate_s18[way].match = ram_match_s18[way];
      candidate_s18[way].timed_out =
          timed_out_signs(time_table_epoch_s18, ram_word_s18[way].expiry);
      for (int depth = INFLIGHT_DEPTH - 1; depth >= 1; depth--) begin
        if (older_hit_s18[depth][way]) begin
          table_overlay_word_s18[way]  = write_view[depth].word;
          candidate_s18[way].valid     = write_view[depth].word.valid;
          candidate_s18[way].match     = older_match_s18[depth];
          candidate_s18[way].timed_out = inflight_timed_out_s18[depth];
        end
      end
      if (newest_hit_s18[way]) begin
        table_overlay_word_s18[way]  = write_view[NEWEST].word;
        candidate_s18[way].valid     = write_view[NEWEST].word.valid;
        candidate_s18[way].match     = newest_table_match_s18;
        candidate_s18[way].timed_out = inflight_timed_out_s18[NEWEST];
      end
      way_context_s18[way] = context_of(
        context_table_verdict_set_s18,
        ctrl_profile_table[front_item_s18.bank],
        table_overlay_word_s18[way].profile,
        table_overlay_word_s18[way].kind,
        table_overlay_word_s18[way].ipv6,
        table_overlay_word_s18[way].checksum_present
      );
    end
  end

  // first valid match, or the addressed way of a location operation
  logic             location_op_s18;
  logic             found_s18;
  logic [WAY_W-1:0] first_way_s18;

  assign location_op_s18 = (front_item_s18.op == OP_READOUT) ||
      (front_item_s18.op == OP_INVALIDATE);

  always_comb begin
    found_s18     = 1'b0;
    first_way_s18 = '0;
    if (location_op_s18) begin
      found_s18     = !front_item_s18.target.stash;
      first_way_s18 = front_item_s18.target.way;
    end else begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (candidate_s18[way].valid && candidate_s18[way].match) begin
          found_s18     = 1'b1;
          first_way_s18 = WAY_W'(unsigned'(way));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      table_decide_candidate_s19 <= candidate_s18;
      table_decide_found_s19     <= found_s18;
      table_decide_way_s19       <= first_way_s18;
      table_decide_word_s19      <= table_overlay_word_s18[first_way_s18];
      table_decide_context_s19   <= way_context_s18[first_way_s18];
    end
  end

endmodule
